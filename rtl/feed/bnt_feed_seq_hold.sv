module bnt_feed_seq_hold
  import bnt_feed_pkg::*;
  import bnt_feed_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // head read, descriptor in the next cycle
    input  logic                  i_rd_valid,
    input  logic       [CH_W-1:0] i_rd_ch,
    input  logic                  i_rd_next,
    output hold_desc_t            o_rd_desc,

    // push at the tail
    input logic                  i_push,
    input logic       [CH_W-1:0] i_push_ch,
    input hold_desc_t            i_push_desc,

    // pop of the head
    input logic            i_pop,
    input logic [CH_W-1:0] i_pop_ch,

    // list lengths and free descriptors
    output logic [HOLD_CNT_W-1:0] o_count     [NUM_CH],
    output logic [HOLD_CNT_W-1:0] o_free_count
);

  localparam int DESC_W = $bits(hold_desc_t);
  localparam logic [HOLD_CNT_W-1:0] ALL_FREE = HOLD_CNT_W'(HOLD_DEPTH);

  // lists and links
  logic [    HOLD_W-1:0] head_r       [    NUM_CH];
  logic [    HOLD_W-1:0] tail_r       [    NUM_CH];
  logic [HOLD_CNT_W-1:0] count_r      [    NUM_CH];
  logic [    HOLD_W-1:0] next_r       [HOLD_DEPTH];
  logic [    HOLD_W-1:0] free_head_r;
  logic [    HOLD_W-1:0] free_tail_r;
  logic [HOLD_CNT_W-1:0] free_count_r;

  logic [    HOLD_W-1:0] rd_head;
  logic [    HOLD_W-1:0] raddr;
  logic [    HOLD_W-1:0] alloc;
  logic [    HOLD_W-1:0] pop_idx;
  logic [    HOLD_W-1:0] pop_next;
  logic [    HOLD_W-1:0] push_tail;
  logic                  push_first;
  logic [    DESC_W-1:0] rdata;

  // read of the head, or of the entry behind it
  assign rd_head = head_r[i_rd_ch];
  assign raddr = i_rd_next ? next_r[rd_head] : rd_head;

  // a push takes the free list head, a pop returns the list head to the free tail
  assign alloc = free_head_r;
  assign pop_idx = head_r[i_pop_ch];
  assign pop_next = next_r[pop_idx];
  assign push_tail = tail_r[i_push_ch];
  assign push_first = (count_r[i_push_ch] == '0);

  bnt_rf_1r1w #(
      .WIDTH(DESC_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (i_push),
      .i_waddr(alloc),
      .i_wdata(i_push_desc),
      .i_ren  (i_rd_valid),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  assign o_rd_desc = rdata;

  // list heads, tails and lengths
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        head_r[c]  <= '0;
        tail_r[c]  <= '0;
        count_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (i_push && (i_push_ch == CH_W'(c))) begin
          if (push_first) begin
            head_r[c] <= alloc;
          end
          tail_r[c]  <= alloc;
          count_r[c] <= count_r[c] + 1'b1;
        end
        if (i_pop && (i_pop_ch == CH_W'(c))) begin
          head_r[c]  <= pop_next;
          count_r[c] <= count_r[c] - 1'b1;
        end
      end
    end
  end

  // links, every descriptor on the free list after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int d = 0; d < HOLD_DEPTH; d++) begin
        next_r[d] <= HOLD_W'(d + 1);
      end
    end else begin
      for (int d = 0; d < HOLD_DEPTH; d++) begin
        if (i_push && !push_first && (push_tail == HOLD_W'(d))) begin
          next_r[d] <= alloc;
        end
        if (i_pop && (free_count_r != '0) && (free_tail_r == HOLD_W'(d))) begin
          next_r[d] <= pop_idx;
        end
      end
    end
  end

  // free list
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_head_r  <= '0;
      free_tail_r  <= HOLD_W'(HOLD_DEPTH - 1);
      free_count_r <= ALL_FREE;
    end else begin
      if (i_push) begin
        free_head_r  <= next_r[free_head_r];
        free_count_r <= free_count_r - 1'b1;
      end
      if (i_pop) begin
        if (free_count_r == '0) begin
          free_head_r <= pop_idx;
        end
        free_tail_r  <= pop_idx;
        free_count_r <= free_count_r + 1'b1;
      end
    end
  end

  assign o_count = count_r;
  assign o_free_count = free_count_r;

  // descriptors in use, for the checks
  logic [HOLD_DEPTH-1:0] in_use_r;
  logic [HOLD_CNT_W+CH_W:0] listed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r <= '0;
    end else begin
      if (i_push) begin
        in_use_r[alloc] <= 1'b1;
      end
      if (i_pop) begin
        in_use_r[pop_idx] <= 1'b0;
      end
    end
  end

  always_comb begin
    listed = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      listed = listed + (HOLD_CNT_W + CH_W + 1)'(count_r[c]);
    end
  end

  // one list operation a cycle
  a_push_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && i_pop));
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> free_count_r != '0);
  a_push_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !in_use_r[alloc]);
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop |-> count_r[i_pop_ch] != '0 && in_use_r[pop_idx]);

  // no descriptor lost
  a_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    listed + (HOLD_CNT_W + CH_W + 1)'(free_count_r) == (HOLD_CNT_W + CH_W + 1)'(HOLD_DEPTH));
  a_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(in_use_r) == 32'(listed));
  a_free_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_count_r != '0 |-> !in_use_r[free_head_r] && !in_use_r[free_tail_r]);

  // list ends
  for (genvar c = 0; c < NUM_CH; c++) begin : g_list_check
    a_ends_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[c] != '0 |-> in_use_r[head_r[c]] && in_use_r[tail_r[c]]);
    a_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[c] == HOLD_CNT_W'(1) |-> head_r[c] == tail_r[c]);
  end

endmodule
