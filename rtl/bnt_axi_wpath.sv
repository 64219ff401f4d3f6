module bnt_axi_wpath
  import bnt_pkg::*;
#(
    parameter  int NTRK = NUM_TRK,
    localparam int TW   = $clog2(NTRK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocated segments in issue order
    input logic               i_seg_valid,
    input logic [     TW-1:0] i_seg_idx,
    input logic [ OFFS_W-1:0] i_seg_beats,
    input logic [BURST_W-1:0] i_seg_burst,
    input logic               i_seg_last,

    // w
    input  logic               i_wvalid,
    output logic               o_wready,
    input  logic [ DATA_W-1:0] i_wdata,
    input  logic [ STRB_W-1:0] i_wstrb,
    input  logic               i_wlast,
    input  logic [WUSER_W-1:0] i_wuser,

    // data slot
    input  logic              i_wslot_vld,
    input  logic [SLOT_W-1:0] i_wslot_idx,
    output logic              o_wslot_take,

    // segment write
    output logic              o_wseg_valid,
    input  logic              i_wseg_ready,
    output logic [    TW-1:0] o_wseg_idx,
    output logic [SLOT_W-1:0] o_wseg_slot,
    output logic [STRB_W-1:0] o_wseg_mask,
    output logic              o_wseg_poison,
    output logic [DATA_W-1:0] o_wseg_data,

    // poisoned beat
    output logic               o_poison_valid,
    output logic [BURST_W-1:0] o_poison_burst
);

  // every queued segment holds a tracker, so NTRK entries never overflow
  localparam int SQ_DEPTH = NTRK;
  localparam int SQ_W = TW + OFFS_W + BURST_W + 1;
  localparam int SQ_CNT_W = $clog2(SQ_DEPTH + 1);
  localparam int WUSER_POISON = 0;
  localparam int BYTE_W = 8;

  // segment queue
  logic sq_in_ready;
  logic sq_valid;
  logic sq_pop;
  logic [SQ_W-1:0] sq_data;
  logic [SQ_CNT_W-1:0] unused_sq_count;
  logic unused_sq_full;
  logic unused_sq_empty;
  logic [TW-1:0] sq_idx;
  logic [OFFS_W-1:0] sq_beats;
  logic [BURST_W-1:0] sq_burst;
  logic sq_last;

  // beat position
  logic [OFFS_W-1:0] beat_r;
  logic first;
  logic last_beat;
  logic w_take;

  // staging register, for the beats of a segment before its last
  logic [SLOT_W-1:0] stage_slot_r;
  logic [STRB_W-1:0] stage_mask_r;
  logic stage_poison_r;
  logic [DATA_W-1:0] stage_data_r;

  // output register
  logic out_vld_r;
  logic [TW-1:0] out_idx_r;
  logic [SLOT_W-1:0] out_slot_r;
  logic [STRB_W-1:0] out_mask_r;
  logic out_poison_r;
  logic [DATA_W-1:0] out_data_r;
  logic out_free;

  // beat merge
  logic [DATA_W-1:0] merge_data;
  logic [STRB_W-1:0] merge_mask;
  logic merge_poison;
  logic [SLOT_W-1:0] merge_slot;

  bnt_fifo #(
      .WIDTH          (SQ_W),
      .DEPTH          (SQ_DEPTH),
      .CHECK_IN_STABLE(1'b0)
  ) u_segq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_seg_valid),
      .o_in_ready (sq_in_ready),
      .i_in_data  ({i_seg_idx, i_seg_beats, i_seg_burst, i_seg_last}),
      .o_out_valid(sq_valid),
      .i_out_ready(sq_pop),
      .o_out_data (sq_data),
      .o_count    (unused_sq_count),
      .o_full     (unused_sq_full),
      .o_empty    (unused_sq_empty)
  );

  assign {sq_idx, sq_beats, sq_burst, sq_last} = sq_data;

  // beat acceptance
  assign first = beat_r == '0;
  assign last_beat = beat_r == sq_beats;
  // A segment's last beat is taken only in a cycle in which the output register is empty or
  // written, so every segment is presented to the buffer in the cycle after its last beat and
  // never waits behind an earlier segment (cut-through). Closed while i_rst_n is low, as the
  // beat position is reset at the next edge.
  assign out_free = !out_vld_r || i_wseg_ready;
  assign o_wready = i_rst_n && sq_valid && (!first || i_wslot_vld) && (!last_beat || out_free);
  assign w_take = i_wvalid && o_wready;
  assign sq_pop = w_take && last_beat;
  assign o_wslot_take = w_take && first;

  always_comb begin
    for (int i = 0; i < STRB_W; i++) begin
      merge_data[BYTE_W*i+:BYTE_W] =
          i_wstrb[i] ? i_wdata[BYTE_W*i+:BYTE_W] : stage_data_r[BYTE_W*i+:BYTE_W];
    end
  end

  assign merge_mask   = (first ? '0 : stage_mask_r) | i_wstrb;
  assign merge_poison = (!first && stage_poison_r) || i_wuser[WUSER_POISON];
  assign merge_slot   = first ? i_wslot_idx : stage_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      out_vld_r <= 1'b0;
    end else begin
      if (w_take) begin
        beat_r <= last_beat ? '0 : beat_r + 1'b1;
      end
      if (sq_pop) begin
        out_vld_r <= 1'b1;
      end else if (i_wseg_ready) begin
        out_vld_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_take && !last_beat) begin
      stage_slot_r   <= merge_slot;
      stage_mask_r   <= merge_mask;
      stage_poison_r <= merge_poison;
      stage_data_r   <= merge_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sq_pop) begin
      out_idx_r <= sq_idx;
      out_slot_r <= merge_slot;
      out_mask_r <= merge_mask;
      out_poison_r <= merge_poison;
      out_data_r <= merge_data;
    end
  end

  assign o_wseg_valid = out_vld_r;
  assign o_wseg_idx = out_idx_r;
  assign o_wseg_slot = out_slot_r;
  assign o_wseg_mask = out_mask_r;
  assign o_wseg_poison = out_poison_r;
  assign o_wseg_data = out_data_r;

  assign o_poison_valid = w_take && i_wuser[WUSER_POISON];
  assign o_poison_burst = sq_burst;

  // one queue entry per allocated segment
  a_sq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seg_valid |-> sq_in_ready);

  // w held until taken
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_wvalid && !o_wready |=> i_wvalid && $stable(
      {i_wdata, i_wstrb, i_wlast, i_wuser}
  ));

  // wlast marks the last beat of the burst's last segment
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_take |-> i_wlast == (sq_last && last_beat));

  a_slot_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wslot_take |-> i_wslot_vld);
  // a segment is presented in the cycle after its last beat
  a_seg_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sq_pop |=> o_wseg_valid && o_wseg_idx == $past(
      sq_idx
  ));
  a_beat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sq_valid |-> beat_r <= sq_beats);

  // segment write held until taken
  a_wseg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && out_vld_r && !i_wseg_ready |=> out_vld_r && $stable(
      {out_idx_r, out_slot_r, out_mask_r, out_poison_r, out_data_r}
  ));

endmodule
