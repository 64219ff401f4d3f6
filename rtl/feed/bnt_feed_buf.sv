module bnt_feed_buf
  import bnt_feed_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // admission, one bank a line
    input  logic                 i_rsv_valid [NUM_LINE],
    input  logic                 i_rsv_sub   [NUM_LINE],
    input  logic [SUB_RSV_W-1:0] i_rsv_first [NUM_LINE],
    input  logic [SUB_RSV_W-1:0] i_rsv_second[NUM_LINE],
    output logic [SUB_CNT_W-1:0] o_avail     [NUM_LINE][NUM_SUB],
    input  logic                 i_ret_valid [NUM_LINE],
    input  logic [SUB_RSV_W-1:0] i_ret_cells [NUM_LINE][NUM_SUB],

    // cell writes
    input  logic              i_wr_valid[NUM_LINE],
    input  logic              i_wr_sub  [NUM_LINE],
    input  logic              i_wr_first[NUM_LINE],
    input  logic [DATA_W-1:0] i_wr_data [NUM_LINE],
    output logic [CELL_W-1:0] o_wr_cell [NUM_LINE],

    // free queues
    input  logic  i_free_valid[NUM_LINE],
    output logic  o_free_ready[NUM_LINE],
    input  free_t i_free      [NUM_LINE],

    // packet reader
    input  logic               i_pkt_valid,
    output logic               o_pkt_ready,
    input  line_e              i_pkt_line,
    input  free_t              i_pkt,
    output logic               o_cell_valid,
    input  logic               i_cell_ready,
    output logic  [DATA_W-1:0] o_cell_data,
    output logic               o_cell_last,

    output logic [CELL_W:0] o_free_cells[NUM_LINE]
);

  // The macro read takes a cycle, so a read is started only with room for its data in the
  // skid queue, counting the read in flight. Three entries keep one cell a cycle.
  localparam int SKID_DEPTH = 3;
  localparam int SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam logic [SKID_CNT_W-1:0] SKID_FULL = SKID_CNT_W'(SKID_DEPTH);
  localparam logic [NCELL_W-1:0] ONE_CELL = NCELL_W'(1);
  localparam logic [NCELL_W-1:0] CELLS_MAX = NCELL_W'(MAX_CELLS);
  localparam int SUB_BIT = CELL_W - 1;

  // reader state
  logic                  cur_valid_r;
  line_e                 cur_line_r;
  logic  [   CELL_W-1:0] cur_cell_r;
  logic  [  NCELL_W-1:0] cur_left_r;
  logic                  cur_last;
  logic                  credit;
  logic                  rd_go;
  logic                  pkt_take;

  // banks
  logic                  bank_rd_ready[NUM_LINE];
  logic                  bank_rd_valid[NUM_LINE];
  logic  [SUB_IDX_W-1:0] bank_rd_link [NUM_LINE];
  logic  [   DATA_W-1:0] bank_rd_data [NUM_LINE];

  for (genvar l = 0; l < NUM_LINE; l++) begin : g_bank
    assign bank_rd_valid[l] = rd_go && (cur_line_r == line_e'(l));

    bnt_feed_buf_bank u_bank (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_rsv_valid (i_rsv_valid[l]),
        .i_rsv_sub   (i_rsv_sub[l]),
        .i_rsv_first (i_rsv_first[l]),
        .i_rsv_second(i_rsv_second[l]),
        .o_avail     (o_avail[l]),
        .i_ret_valid (i_ret_valid[l]),
        .i_ret_cells (i_ret_cells[l]),
        .i_wr_valid  (i_wr_valid[l]),
        .i_wr_sub    (i_wr_sub[l]),
        .i_wr_first  (i_wr_first[l]),
        .i_wr_data   (i_wr_data[l]),
        .o_wr_cell   (o_wr_cell[l]),
        .i_free_valid(i_free_valid[l]),
        .o_free_ready(o_free_ready[l]),
        .i_free      (i_free[l]),
        .o_rd_ready  (bank_rd_ready[l]),
        .i_rd_valid  (bank_rd_valid[l]),
        .i_rd_cell   (cur_cell_r),
        .o_rd_link   (bank_rd_link[l]),
        .o_rd_data   (bank_rd_data[l]),
        .o_free_cells(o_free_cells[l])
    );
  end

  // skid queue
  logic                   inflight_r;
  logic                   inflight_last_r;
  line_e                  inflight_line_r;
  logic                   skid_ready;
  logic  [SKID_CNT_W-1:0] skid_count;
  logic                   unused_skid_full;
  logic                   unused_skid_empty;

  bnt_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (inflight_r),
      .o_in_ready (skid_ready),
      .i_in_data  ({inflight_last_r, bank_rd_data[inflight_line_r]}),
      .o_out_valid(o_cell_valid),
      .i_out_ready(i_cell_ready),
      .o_out_data ({o_cell_last, o_cell_data}),
      .o_count    (skid_count),
      .o_full     (unused_skid_full),
      .o_empty    (unused_skid_empty)
  );

  // read issue
  assign credit = (skid_count + SKID_CNT_W'(inflight_r)) < SKID_FULL;
  assign rd_go = cur_valid_r && credit && bank_rd_ready[cur_line_r];
  assign cur_last = cur_left_r == ONE_CELL;

  // the next packet is taken in the cycle that reads the last cell of the one before
  assign o_pkt_ready = !cur_valid_r || (rd_go && cur_last);
  assign pkt_take = i_pkt_valid && o_pkt_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
      cur_line_r  <= LINE_A;
      cur_cell_r  <= '0;
      cur_left_r  <= '0;
    end else if (pkt_take) begin
      cur_valid_r <= 1'b1;
      cur_line_r  <= i_pkt_line;
      cur_cell_r  <= i_pkt.first_cell;
      cur_left_r  <= i_pkt.cells;
    end else if (rd_go) begin
      cur_valid_r <= !cur_last;
      cur_cell_r  <= {!cur_cell_r[SUB_BIT], bank_rd_link[cur_line_r]};
      cur_left_r  <= cur_left_r - ONE_CELL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r      <= 1'b0;
      inflight_last_r <= 1'b0;
      inflight_line_r <= LINE_A;
    end else begin
      inflight_r      <= rd_go;
      inflight_last_r <= cur_last;
      inflight_line_r <= cur_line_r;
    end
  end

  a_pkt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pkt_valid && !o_pkt_ready |=> i_pkt_valid && $stable(
      {i_pkt_line, i_pkt}
  ));
  a_pkt_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pkt_valid |-> (i_pkt.cells != '0) && (i_pkt.cells <= CELLS_MAX));
  a_pkt_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pkt_valid |-> 32'(i_pkt_line) < NUM_LINE);
  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r |-> skid_ready);
  a_skid_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(skid_count) + 32'(inflight_r) <= SKID_DEPTH);
  a_cell_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_pkt_valid, i_cell_ready, o_cell_valid}
  ));
  a_cell_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cell_valid |-> !$isunknown(
      {o_cell_last, o_cell_data}
  ));

endmodule
