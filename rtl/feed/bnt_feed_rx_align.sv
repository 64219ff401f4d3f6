module bnt_feed_rx_align
  import bnt_feed_pkg::*;
#(
    parameter int BEAT_IDX_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // beats
    input logic                  i_beat,
    input logic [BEAT_IDX_W-1:0] i_beat_idx,
    input logic                  i_beat_last,
    input logic [    DATA_W-1:0] i_data,
    input logic [    DATA_W-1:0] i_prev,

    // frame end, in the cycle after its last beat
    input logic                  i_end,
    input logic [BEAT_IDX_W-1:0] i_end_idx,
    input logic                  i_end_user,
    input logic                  i_end_short,

    // frame shape
    input logic                   i_pay_beat,
    input logic [BEAT_OFFS_W-1:0] i_pay_byte,
    input logic [    NCELL_W-1:0] i_cells,

    // admission
    input logic i_write,
    input logic i_start_sub,

    // cell writes
    output logic              o_wr_valid,
    output logic              o_wr_sub,
    output logic              o_wr_first,
    output logic [DATA_W-1:0] o_wr_data,
    input  logic [CELL_W-1:0] i_wr_cell,

    // frame done, with its last cell write
    output logic               o_done,
    output logic               o_done_user,
    output logic               o_done_short,
    output logic [NCELL_W-1:0] o_done_cells,
    output logic [ CELL_W-1:0] o_done_first_cell
);

  localparam int BYTE_W = 8;
  // the shift is 16 x coarse + 4 x fine + 2 bytes, coarse 4 to 6 taking the current beat alone
  localparam int COARSE_W = 3;
  localparam int NUM_COARSE = 7;
  localparam int COARSE_BYTES = 16;
  localparam int FINE_W = 2;
  localparam int FINE_BYTES = 4;
  localparam int FINE_BASE = 2;
  localparam int MID_BYTES = BEAT_BYTES + FINE_BYTES * (1 << FINE_W) - FINE_BYTES + FINE_BASE;
  localparam int MID_W = MID_BYTES * BYTE_W;
  localparam int WIN_BYTES = COARSE_BYTES * (NUM_COARSE - 1) + MID_BYTES;
  localparam int WIN_W = WIN_BYTES * BYTE_W;
  localparam int IDX_X_W = BEAT_IDX_W + 1;

  // emission
  logic [ IDX_X_W-1:0] beat_idx;
  logic [ IDX_X_W-1:0] end_idx;
  logic [ IDX_X_W-1:0] pay_beat;
  logic [ IDX_X_W-1:0] cells;
  logic [ IDX_X_W-1:0] lead;
  logic [ IDX_X_W-1:0] tail;
  logic [ IDX_X_W-1:0] tail_here;
  logic                emit_lead;
  logic                emit_direct;
  logic                emit_tail;
  logic                tail_follows;
  logic                tok_early;
  logic                tok_late;
  logic                early_r;
  logic                emit;
  logic [ NCELL_W-1:0] emit_idx;
  logic [COARSE_W-1:0] coarse;
  logic [   WIN_W-1:0] win;
  logic [   MID_W-1:0] mid;

  // shift stages
  logic                s1_valid_r;
  logic [ NCELL_W-1:0] s1_idx_r;
  logic [  FINE_W-1:0] s1_fine_r;
  logic [   MID_W-1:0] s1_data_r;
  logic                s1_tok_r;
  logic                s1_early_r;
  logic                s1_user_r;
  logic                s1_short_r;
  logic                s2_valid_r;
  logic [ NCELL_W-1:0] s2_idx_r;
  logic                s2_first_r;
  logic [  DATA_W-1:0] s2_data_r;
  logic                s2_tok_r;
  logic                s2_user_r;
  logic                s2_short_r;

  // written cells of the frame
  logic [ NCELL_W-1:0] written_r;
  logic [  CELL_W-1:0] first_cell_r;

  assign beat_idx = IDX_X_W'(i_beat_idx);
  assign end_idx = IDX_X_W'(i_end_idx);
  assign pay_beat = IDX_X_W'(i_pay_beat);
  assign cells = IDX_X_W'(i_cells);

  // Cell n holds frame bytes from 64 x (q + n) + r, q = i_pay_beat and r = i_pay_byte, so it is
  // complete with beat q + n + 1. The cell that starts in the last beat goes out in the next
  // cycle (tail), except in a two-beat frame whose payload starts in beat 1, which sends it with
  // the last beat (direct).
  assign lead = beat_idx - pay_beat - 1'b1;
  assign tail_here = beat_idx - pay_beat;
  assign tail = end_idx - pay_beat;
  assign emit_lead = i_beat && (beat_idx > pay_beat) && (lead < cells);
  assign emit_direct = i_beat && i_beat_last && i_pay_beat && (i_beat_idx == BEAT_IDX_W'(1)) &&
      (i_cells != '0);
  assign emit_tail = i_end && (end_idx >= pay_beat) && (tail < cells) &&
      !(i_pay_beat && (i_end_idx == BEAT_IDX_W'(1)));
  assign tail_follows = (beat_idx >= pay_beat) && (tail_here < cells) &&
      !(i_pay_beat && (i_beat_idx == BEAT_IDX_W'(1)));

  // a frame is done with its last beat, or a cycle later with a tail cell or a single beat
  assign tok_early = i_beat && i_beat_last && (i_beat_idx != '0) && !tail_follows;
  assign tok_late = i_end && !early_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_r <= 1'b0;
    end else begin
      early_r <= tok_early;
    end
  end

  assign emit = emit_lead || emit_direct || emit_tail;
  assign emit_idx = emit_tail ? NCELL_W'(tail) : (emit_direct ? '0 : NCELL_W'(lead));
  assign coarse = COARSE_W'(i_pay_byte[BEAT_OFFS_W-1:FINE_W+2]) +
      (emit_direct ? COARSE_W'(BEAT_BYTES / COARSE_BYTES) : '0);

  // coarse shift by 16-byte steps
  assign win = {{(WIN_W - 2 * DATA_W) {1'b0}}, i_data, i_prev};

  always_comb begin
    mid = win[0+:MID_W];
    for (int c = 1; c < NUM_COARSE; c++) begin
      if (coarse == COARSE_W'(c)) begin
        mid = win[COARSE_BYTES*BYTE_W*c+:MID_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_tok_r   <= 1'b0;
    end else begin
      s1_valid_r <= emit;
      s1_tok_r   <= tok_early || tok_late;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      s1_idx_r  <= emit_idx;
      s1_fine_r <= i_pay_byte[FINE_W+1:2];
      s1_data_r <= mid;
    end
    if (tok_early || tok_late) begin
      s1_early_r <= tok_early;
      s1_user_r  <= i_end_user;
      s1_short_r <= i_end_short;
    end
  end

  // fine shift by 4-byte steps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_tok_r   <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_tok_r   <= s1_tok_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_idx_r   <= s1_idx_r;
      s2_first_r <= s1_idx_r == '0;
      s2_data_r  <= s1_data_r[BYTE_W*(FINE_BYTES*s1_fine_r+FINE_BASE)+:DATA_W];
    end
    // the end flags of an early token are ready one cycle after its last beat
    if (s1_tok_r) begin
      s2_user_r  <= s1_early_r ? i_end_user : s1_user_r;
      s2_short_r <= s1_early_r ? i_end_short : s1_short_r;
    end
  end

  // cell writes, alternating sub-banks from the start sub-bank
  assign o_wr_valid = s2_valid_r && i_write;
  assign o_wr_sub   = i_start_sub ^ s2_idx_r[0];
  assign o_wr_first = s2_first_r;
  assign o_wr_data  = s2_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (s2_tok_r) begin
      written_r <= '0;
    end else if (o_wr_valid) begin
      written_r <= written_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_wr_valid && o_wr_first) begin
      first_cell_r <= i_wr_cell;
    end
  end

  assign o_done = s2_tok_r;
  assign o_done_user = s2_user_r;
  assign o_done_short = s2_short_r;
  assign o_done_cells = written_r + NCELL_W'(o_wr_valid);
  assign o_done_first_cell = (o_done_cells == '0) ? '0 :
      ((o_wr_valid && o_wr_first) ? i_wr_cell : first_cell_r);

  // one emission a cycle, cells in order from 0
  a_one_emit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {emit_lead, emit_direct, emit_tail}
  ));
  a_one_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tok_early && tok_late));
  a_cell_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_valid |-> (o_wr_first == (written_r == '0)) && (s2_idx_r == written_r));
  a_cells_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> o_done_cells <= NCELL_W'(MAX_CELLS));
  a_pay_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> i_pay_byte[1:0] == 2'd2);

endmodule
