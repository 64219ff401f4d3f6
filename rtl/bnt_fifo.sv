module bnt_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter bit CHECK_IN_STABLE = 1'b1,
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_in_valid,
    output logic             o_in_ready,
    input  logic [WIDTH-1:0] i_in_data,

    output logic             o_out_valid,
    input  logic             i_out_ready,
    output logic [WIDTH-1:0] o_out_data,

    output logic [CNT_W-1:0] o_count,
    output logic             o_full,
    output logic             o_empty
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);

  logic [WIDTH-1:0] mem_r   [DEPTH];
  logic [PTR_W-1:0] wptr_r;
  logic [PTR_W-1:0] rptr_r;
  logic [CNT_W-1:0] count_r;
  logic             push;
  logic             pop;

  assign o_full = (count_r == FULL_CNT);
  assign o_empty = (count_r == '0);
  assign o_count = count_r;
  assign o_in_ready = !o_full;
  assign o_out_valid = !o_empty;
  // a depth that is not a power of two reads only the entries that exist
  if (DEPTH == (1 << PTR_W)) begin : g_read_pow2
    assign o_out_data = mem_r[rptr_r];
  end else begin : g_read_any
    always_comb begin
      o_out_data = mem_r[0];
      for (int e = 1; e < DEPTH; e++) begin
        if (rptr_r == PTR_W'(e)) begin
          o_out_data = mem_r[e];
        end
      end
    end
  end

  assign push = i_in_valid && o_in_ready;
  assign pop  = o_out_valid && i_out_ready;

  // pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r  <= '0;
      rptr_r  <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        wptr_r <= (wptr_r == LAST_PTR) ? '0 : wptr_r + 1'b1;
      end
      if (pop) begin
        rptr_r <= (rptr_r == LAST_PTR) ? '0 : rptr_r + 1'b1;
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wptr_r] <= i_in_data;
    end
  end

  // overflow and underflow
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < FULL_CNT);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  // output held until taken
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_data
  ));

  // producer holds its offer
  if (CHECK_IN_STABLE) begin : g_in_check
    a_in_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_in_valid && !o_in_ready |=> i_in_valid && $stable(
        i_in_data
    ));
  end

endmodule
