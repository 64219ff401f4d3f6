module bnt_feed_buf_walk
  import bnt_feed_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // packets to free
    input  logic  i_free_valid,
    output logic  o_free_ready,
    input  free_t i_free,

    // cell freed this cycle and its link
    output logic                 o_walk_valid,
    output logic [   CELL_W-1:0] o_walk_cell,
    input  logic [SUB_IDX_W-1:0] i_walk_link
);

  localparam int QUEUE_CNT_W = $clog2(FREE_DEPTH + 1);
  localparam logic [NCELL_W-1:0] ONE_CELL = NCELL_W'(1);
  localparam logic [NCELL_W-1:0] CELLS_MAX = NCELL_W'(MAX_CELLS);

  // free queue
  logic                    queue_valid;
  logic                    queue_pop;
  free_t                   queue_head;
  logic  [QUEUE_CNT_W-1:0] unused_queue_count;
  logic                    unused_queue_full;
  logic                    unused_queue_empty;

  bnt_fifo #(
      .WIDTH($bits(free_t)),
      .DEPTH(FREE_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_free_valid),
      .o_in_ready (o_free_ready),
      .i_in_data  (i_free),
      .o_out_valid(queue_valid),
      .i_out_ready(queue_pop),
      .o_out_data (queue_head),
      .o_count    (unused_queue_count),
      .o_full     (unused_queue_full),
      .o_empty    (unused_queue_empty)
  );

  // walk
  logic               walk_valid_r;
  logic [ CELL_W-1:0] walk_cell_r;
  logic [NCELL_W-1:0] walk_left_r;
  logic               walk_last;

  assign walk_last = walk_valid_r && (walk_left_r == ONE_CELL);

  // the next packet starts in the cycle after the last cell of the one before
  assign queue_pop = !walk_valid_r || walk_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
      walk_cell_r  <= '0;
      walk_left_r  <= '0;
    end else if (queue_pop) begin
      walk_valid_r <= queue_valid && (queue_head.cells != '0);
      walk_cell_r  <= queue_head.first_cell;
      walk_left_r  <= queue_head.cells;
    end else begin
      walk_cell_r <= {!walk_cell_r[CELL_W-1], i_walk_link};
      walk_left_r <= walk_left_r - ONE_CELL;
    end
  end

  assign o_walk_valid = walk_valid_r;
  assign o_walk_cell  = walk_cell_r;

  a_free_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> i_free.cells <= CELLS_MAX);
  a_walk_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_valid_r |-> (walk_left_r != '0) && (walk_left_r <= CELLS_MAX));
  a_walk_alternates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_valid_r && !walk_last |=> walk_valid_r && (walk_cell_r[CELL_W-1] != $past(
      walk_cell_r[CELL_W-1]
  )));

endmodule
