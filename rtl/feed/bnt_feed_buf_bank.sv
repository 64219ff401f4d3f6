module bnt_feed_buf_bank
  import bnt_feed_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // admission
    input  logic                 i_rsv_valid,
    input  logic                 i_rsv_sub,
    input  logic [SUB_RSV_W-1:0] i_rsv_first,
    input  logic [SUB_RSV_W-1:0] i_rsv_second,
    output logic [SUB_CNT_W-1:0] o_avail     [NUM_SUB],
    input  logic                 i_ret_valid,
    input  logic [SUB_RSV_W-1:0] i_ret_cells [NUM_SUB],

    // cell writes
    input  logic              i_wr_valid,
    input  logic              i_wr_sub,
    input  logic              i_wr_first,
    input  logic [DATA_W-1:0] i_wr_data,
    output logic [CELL_W-1:0] o_wr_cell,

    // free queue
    input  logic  i_free_valid,
    output logic  o_free_ready,
    input  free_t i_free,

    // packet reads, data the cycle after the read
    output logic                 o_rd_ready,
    input  logic                 i_rd_valid,
    input  logic [   CELL_W-1:0] i_rd_cell,
    output logic [SUB_IDX_W-1:0] o_rd_link,
    output logic [   DATA_W-1:0] o_rd_data,

    output logic [CELL_W:0] o_free_cells
);

  // A read may go ahead of one queued write, so a queue holds up to two writes at the start of
  // a cycle and takes a third in it.
  localparam int QUEUE_DEPTH = 3;
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int QUEUE_W = SUB_IDX_W + DATA_W;
  localparam int SUB_BIT = CELL_W - 1;

  // read and walk cells
  logic                 rd_sub;
  logic [SUB_IDX_W-1:0] rd_idx;
  logic                 walk_valid;
  logic [   CELL_W-1:0] walk_cell;
  logic [SUB_IDX_W-1:0] walk_link;
  logic                 walk_sub;
  logic [SUB_IDX_W-1:0] walk_idx;

  assign rd_sub   = i_rd_cell[SUB_BIT];
  assign rd_idx   = i_rd_cell[SUB_IDX_W-1:0];
  assign walk_sub = walk_cell[SUB_BIT];
  assign walk_idx = walk_cell[SUB_IDX_W-1:0];

  // cells read last cycle, freed now
  logic                 read_free_valid_r;
  logic [   CELL_W-1:0] read_free_cell_r;

  // sub-bank outputs
  logic [SUB_IDX_W-1:0] next_idx          [NUM_SUB];
  logic [SUB_CNT_W-1:0] sub_free_cells    [NUM_SUB];
  logic [  NUM_SUB-1:0] write_queued;
  logic [  NUM_SUB-1:0] read_ok;
  logic [   DATA_W-1:0] sram_rdata        [NUM_SUB];
  logic [SUB_IDX_W-1:0] wr_idx;

  assign wr_idx = next_idx[i_wr_sub];
  assign o_wr_cell = {i_wr_sub, wr_idx};

  for (genvar s = 0; s < NUM_SUB; s++) begin : g_sub
    logic [  SUB_RSV_W-1:0] rsv_cells;
    logic [  SUB_RSV_W-1:0] ret_cells;
    logic                   take;
    logic                   read_free;
    logic                   walk_free;
    logic                   read_here;
    logic                   queue_ready;
    logic [    QUEUE_W-1:0] queue_head;
    logic [  SUB_IDX_W-1:0] queue_idx;
    logic [     DATA_W-1:0] queue_data;
    logic                   sram_en;
    logic [  SUB_IDX_W-1:0] sram_addr;
    logic                   sram_we;
    logic [QUEUE_CNT_W-1:0] queue_count;
    logic [  SUB_IDX_W-1:0] tail_idx_r;
    logic                   unused_queue_full;
    logic                   unused_queue_empty;

    // admission share of this sub-bank
    always_comb begin
      rsv_cells = '0;
      if (i_rsv_valid) begin
        rsv_cells = (i_rsv_sub == 1'(s)) ? i_rsv_first : i_rsv_second;
      end
    end

    assign ret_cells = i_ret_valid ? i_ret_cells[s] : '0;
    assign take = i_wr_valid && (i_wr_sub == 1'(s));
    assign read_free = read_free_valid_r && (read_free_cell_r[SUB_BIT] == 1'(s));
    assign walk_free = walk_valid && (walk_sub == 1'(s));

    bnt_feed_buf_pool u_pool (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_rsv_cells      (rsv_cells),
        .i_ret_cells      (ret_cells),
        .o_avail          (o_avail[s]),
        .i_take           (take),
        .o_next_idx       (next_idx[s]),
        .i_read_free_valid(read_free),
        .i_read_free_idx  (read_free_cell_r[SUB_IDX_W-1:0]),
        .i_walk_free_valid(walk_free),
        .i_walk_free_idx  (walk_idx),
        .o_free_cells     (sub_free_cells[s])
    );

    // write queue
    // Cell writes reach the macros from the queue, one cycle or more after they arrive. The
    // queue takes nothing while full, even in a cycle that drains it.
    bnt_fifo #(
        .WIDTH(QUEUE_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_write_queue (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (take),
        .o_in_ready (queue_ready),
        .i_in_data  ({wr_idx, i_wr_data}),
        .o_out_valid(write_queued[s]),
        .i_out_ready(sram_we),
        .o_out_data (queue_head),
        .o_count    (queue_count),
        .o_full     (unused_queue_full),
        .o_empty    (unused_queue_empty)
    );

    assign queue_idx  = queue_head[DATA_W+:SUB_IDX_W];
    assign queue_data = queue_head[DATA_W-1:0];

    // last write queued, the tail while two are queued
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tail_idx_r <= '0;
      end else if (take) begin
        tail_idx_r <= wr_idx;
      end
    end

    // port
    // The packet read goes ahead of the queued writes while they are not to its cell, and
    // the queue then holds at most two writes at the start of a cycle. A write phase that
    // moves at a frame boundary is taken up by the queue this way, and the reader keeps one
    // cell a cycle. With two queued writes the read goes first only in a cycle without a new
    // write to the sub-bank.
    assign read_ok[s] = !write_queued[s] || ((queue_idx != rd_idx) &&
        ((queue_count == QUEUE_CNT_W'(1)) ||
         ((queue_count == QUEUE_CNT_W'(2)) && !take && (tail_idx_r != rd_idx))));
    assign read_here = i_rd_valid && (rd_sub == 1'(s));
    assign sram_we = write_queued[s] && !read_here;
    assign sram_en = sram_we || read_here;
    assign sram_addr = sram_we ? queue_idx : rd_idx;

    bnt_sram_1rw #(
        .WIDTH(DATA_W),
        .DEPTH(SUB_CELLS)
    ) u_sram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (sram_en),
        .i_we   (sram_we),
        .i_addr (sram_addr),
        .i_wdata(queue_data),
        .o_rdata(sram_rdata[s])
    );

    a_queue_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> queue_ready);
    a_read_after_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_here |-> !write_queued[s] || ((queue_idx != rd_idx) && (tail_idx_r != rd_idx)));
    a_queue_two :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count) <= QUEUE_DEPTH - 1);
  end

  assign o_rd_ready = read_ok[rd_sub];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_free_valid_r <= 1'b0;
      read_free_cell_r  <= '0;
    end else begin
      read_free_valid_r <= i_rd_valid;
      read_free_cell_r  <= i_rd_cell;
    end
  end

  // read data of the sub-bank read last cycle
  logic rd_sub_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_sub_r <= 1'b0;
    end else if (i_rd_valid) begin
      rd_sub_r <= rd_sub;
    end
  end

  assign o_rd_data = sram_rdata[rd_sub_r];

  // links
  // A cell's link names the next cell of its packet, which is always in the other sub-bank.
  logic [SUB_IDX_W-1:0] link_r       [NUM_SUB][SUB_CELLS];
  logic                 prev_valid_r;
  logic [   CELL_W-1:0] prev_cell_r;
  logic                 link_set;

  assign link_set = i_wr_valid && !i_wr_first && prev_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        for (int c = 0; c < SUB_CELLS; c++) begin
          link_r[s][c] <= '0;
        end
      end
    end else if (link_set) begin
      link_r[prev_cell_r[SUB_BIT]][prev_cell_r[SUB_IDX_W-1:0]] <= wr_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
      prev_cell_r  <= '0;
    end else if (i_wr_valid) begin
      prev_valid_r <= 1'b1;
      prev_cell_r  <= o_wr_cell;
    end
  end

  assign o_rd_link = link_r[rd_sub][rd_idx];
  assign walk_link = link_r[walk_sub][walk_idx];

  // walker
  bnt_feed_buf_walk u_walk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_free_valid(i_free_valid),
      .o_free_ready(o_free_ready),
      .i_free      (i_free),
      .o_walk_valid(walk_valid),
      .o_walk_cell (walk_cell),
      .i_walk_link (walk_link)
  );

  // free cells of the bank
  logic [CELL_W:0] free_cells_r;
  logic [CELL_W:0] free_cells_sum;

  always_comb begin
    free_cells_sum = '0;
    for (int s = 0; s < NUM_SUB; s++) begin
      free_cells_sum = free_cells_sum + (CELL_W + 1)'(sub_free_cells[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_cells_r <= (CELL_W + 1)'(BANK_CELLS);
    end else begin
      free_cells_r <= free_cells_sum;
    end
  end

  assign o_free_cells = free_cells_r;

  a_write_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid && !i_wr_first |-> prev_valid_r && (i_wr_sub != prev_cell_r[SUB_BIT]));
  a_rd_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> o_rd_ready);
  a_rsv_sizes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsv_valid |-> (i_rsv_first >= i_rsv_second) && (32'(i_rsv_first) <= (MAX_CELLS + 1) / 2));
  a_wr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_rsv_valid, i_ret_valid, i_wr_valid, i_rd_valid}
  ));
  a_wr_fields_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !$isunknown(
      {i_wr_sub, i_wr_first}
  ));

endmodule
