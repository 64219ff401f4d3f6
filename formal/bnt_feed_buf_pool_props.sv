// ports carry the unit's own names, so a bind connects them with .*
module bnt_feed_buf_pool_props
  import bnt_feed_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // admission
    input logic [SUB_RSV_W-1:0] i_rsv_cells,
    input logic [SUB_RSV_W-1:0] i_ret_cells,
    input logic [SUB_CNT_W-1:0] o_avail,

    // allocation
    input logic                 i_take,
    input logic [SUB_IDX_W-1:0] o_next_idx,

    // frees
    input logic                 i_read_free_valid,
    input logic [SUB_IDX_W-1:0] i_read_free_idx,
    input logic                 i_walk_free_valid,
    input logic [SUB_IDX_W-1:0] i_walk_free_idx,

    input logic [SUB_CNT_W-1:0] o_free_cells
);

  localparam int RSV_SUM_W = SUB_CNT_W + 1;
  localparam logic [SUB_CNT_W-1:0] ALL_CELLS = SUB_CNT_W'(SUB_CELLS);

  // shadow of the cells handed out and not yet freed, and of the reservations not yet used
  logic [SUB_CELLS-1:0] held_r;
  logic [RSV_SUM_W-1:0] reserved_r;
  logic [SUB_CNT_W-1:0] held_count_r;
  logic [RSV_SUM_W-1:0] reserved_in;
  logic [RSV_SUM_W-1:0] reserved_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int c = 0; c < SUB_CELLS; c++) begin
        if (i_take && (o_next_idx == SUB_IDX_W'(c))) begin
          held_r[c] <= 1'b1;
        end
        if ((i_read_free_valid && (i_read_free_idx == SUB_IDX_W'(c))) ||
            (i_walk_free_valid && (i_walk_free_idx == SUB_IDX_W'(c)))) begin
          held_r[c] <= 1'b0;
        end
      end
    end
  end

  assign reserved_in  = reserved_r + RSV_SUM_W'(i_rsv_cells);
  assign reserved_out = RSV_SUM_W'(i_take) + RSV_SUM_W'(i_ret_cells);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_in - reserved_out;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_count_r <= '0;
    end else begin
      held_count_r <= held_count_r + SUB_CNT_W'(i_take) - SUB_CNT_W'(i_read_free_valid) -
          SUB_CNT_W'(i_walk_free_valid);
    end
  end

  // environment, as the bank and admission drive the pool
  logic rsv_fits;
  logic take_reserved;
  logic read_free_held;
  logic walk_free_held;
  logic frees_distinct;

  assign rsv_fits = i_rsv_cells <= o_avail;
  assign take_reserved = reserved_out <= reserved_in;
  assign read_free_held = !i_read_free_valid || held_r[i_read_free_idx];
  assign walk_free_held = !i_walk_free_valid || held_r[i_walk_free_idx];
  assign frees_distinct = !i_read_free_valid || !i_walk_free_valid ||
      (i_read_free_idx != i_walk_free_idx);

  // properties
  logic take_free;
  logic count_held;
  logic avail_reserved;

  assign take_free = !i_take || !held_r[o_next_idx];
  assign count_held = o_free_cells == ALL_CELLS - held_count_r;
  assign avail_reserved = RSV_SUM_W'(o_avail) + reserved_r == RSV_SUM_W'(o_free_cells);

`ifdef FORMAL

  bnt_fv_assume u_as_rsv_fits (.i_ok(!i_rst_n || rsv_fits));
  bnt_fv_assume u_as_take_reserved (.i_ok(!i_rst_n || take_reserved));
  bnt_fv_assume u_as_read_free_held (.i_ok(!i_rst_n || read_free_held));
  bnt_fv_assume u_as_walk_free_held (.i_ok(!i_rst_n || walk_free_held));
  bnt_fv_assume u_as_frees_distinct (.i_ok(!i_rst_n || frees_distinct));

  // a cell is handed out only while free, and every free returns it to the count
  bnt_fv_assert u_f_take_free (.i_ok(!i_rst_n || take_free));
  bnt_fv_assert u_f_count_held (.i_ok(!i_rst_n || count_held));
  bnt_fv_assert u_f_avail_reserved (.i_ok(!i_rst_n || avail_reserved));

`else

  // the environment, which the proof assumes, checked against the bank and admission
  a_rsv_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsv_fits);
  a_take_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_reserved);
  a_read_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_free_held);
  a_walk_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_free_held);
  a_frees_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frees_distinct);

  // a cell is handed out only while free, and every free returns it to the count
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !held_r[o_next_idx]);
  a_count_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_cells == ALL_CELLS - held_count_r);
  a_avail_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      RSV_SUM_W'(o_avail) + reserved_r == RSV_SUM_W'(o_free_cells));

`endif

endmodule
