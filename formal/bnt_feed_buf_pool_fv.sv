module bnt_feed_buf_pool_fv
  import bnt_feed_pkg::*;
#(
    parameter bit FILL = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SUB_RSV_W-1:0] i_rsv_cells,
    input logic [SUB_RSV_W-1:0] i_ret_cells,
    input logic                 i_take,
    input logic                 i_read_free_valid,
    input logic [SUB_IDX_W-1:0] i_read_free_idx,
    input logic                 i_walk_free_valid,
    input logic [SUB_IDX_W-1:0] i_walk_free_idx
);

  localparam int PREFETCH = 2;

  logic [SUB_CNT_W-1:0] o_avail;
  logic [SUB_IDX_W-1:0] o_next_idx;
  logic [SUB_CNT_W-1:0] o_free_cells;

  // reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  // the proof starts from this initial value, which marks its first cycle
  logic                 init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  bnt_fv_assume u_as_init_reset (.i_ok(!init_r || !i_rst_n));

  bnt_feed_buf_pool u_pool (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rsv_cells      (i_rsv_cells),
      .i_ret_cells      (i_ret_cells),
      .o_avail          (o_avail),
      .i_take           (i_take),
      .o_next_idx       (o_next_idx),
      .i_read_free_valid(i_read_free_valid),
      .i_read_free_idx  (i_read_free_idx),
      .i_walk_free_valid(i_walk_free_valid),
      .i_walk_free_idx  (i_walk_free_idx),
      .o_free_cells     (o_free_cells)
  );

  bnt_feed_buf_pool_props u_props (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rsv_cells      (i_rsv_cells),
      .i_ret_cells      (i_ret_cells),
      .o_avail          (o_avail),
      .i_take           (i_take),
      .o_next_idx       (o_next_idx),
      .i_read_free_valid(i_read_free_valid),
      .i_read_free_idx  (i_read_free_idx),
      .i_walk_free_valid(i_walk_free_valid),
      .i_walk_free_idx  (i_walk_free_idx),
      .o_free_cells     (o_free_cells)
  );

  // induction lemmas: every cell is exactly one of held, in the bitmap or prefetched
  logic [SUB_CELLS-1:0] prefetched;

  always_comb begin
    prefetched = '0;
    for (int p = 0; p < PREFETCH; p++) begin
      if (32'(p) < 32'(u_pool.prefetch_cnt_r)) begin
        prefetched[u_pool.prefetch_idx_r[p]] = 1'b1;
      end
    end
  end

  for (genvar c = 0; c < SUB_CELLS; c++) begin : g_cell
    bnt_fv_assert u_inv_one_place (
        .i_ok(!i_rst_n || (2'(u_props.held_r[c]) + 2'(u_pool.free_r[c]) +
            2'(prefetched[c]) == 2'd1))
    );
  end

  bnt_fv_assert u_inv_prefetch_count (
      .i_ok(!i_rst_n || (32'(u_pool.prefetch_cnt_r) ==
          ((32'(u_pool.free_cnt_r) >= PREFETCH) ? PREFETCH : 32'(u_pool.free_cnt_r))))
  );
  bnt_fv_assert u_inv_prefetch_distinct (
      .i_ok(!i_rst_n || (32'(u_pool.prefetch_cnt_r) < PREFETCH) ||
          (u_pool.prefetch_idx_r[0] != u_pool.prefetch_idx_r[1]))
  );
  bnt_fv_assert u_inv_reserved (
      .i_ok(!i_rst_n || (u_props.reserved_r <= (SUB_CNT_W + 1)'(u_pool.free_cnt_r)))
  );

  // The bitmap's cells are counted in groups of four, each group by a counter that follows the
  // pool's own picks and frees. The solver then never relates two sums over the whole bitmap,
  // which it did not finish within ten minutes.
  localparam int QUAD = 4;
  localparam int NUM_QUAD = SUB_CELLS / QUAD;
  localparam int QUAD_CNT_W = $clog2(QUAD + 1);

  logic [QUAD_CNT_W-1:0] quad_count_r[NUM_QUAD];
  logic [ SUB_CNT_W-1:0] quad_sum;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_QUAD; q++) begin
      logic [QUAD_CNT_W-1:0] count;
      count = quad_count_r[q];
      if (u_pool.pick_to_prefetch && (u_pool.pick_onehot[q*QUAD+:QUAD] != '0)) begin
        count = count - 1'b1;
      end
      if (i_read_free_valid && !u_pool.read_to_prefetch &&
          (32'(i_read_free_idx) / QUAD == q)) begin
        count = count + 1'b1;
      end
      if (i_walk_free_valid && !u_pool.walk_to_prefetch &&
          (32'(i_walk_free_idx) / QUAD == q)) begin
        count = count + 1'b1;
      end
      if (!i_rst_n) begin
        count = (q == 0) ? QUAD_CNT_W'(QUAD - PREFETCH) : QUAD_CNT_W'(QUAD);
      end
      quad_count_r[q] <= count;
    end
  end

  always_comb begin
    quad_sum = '0;
    for (int q = 0; q < NUM_QUAD; q++) begin
      quad_sum = quad_sum + SUB_CNT_W'(quad_count_r[q]);
    end
  end

  for (genvar q = 0; q < NUM_QUAD; q++) begin : g_quad
    bnt_fv_assert u_inv_quad_count (
        .i_ok(!i_rst_n || (32'(quad_count_r[q]) == $countones(u_pool.free_r[q*QUAD+:QUAD])))
    );
  end

  bnt_fv_assert u_inv_free_count (
      .i_ok(!i_rst_n || (u_pool.free_cnt_r == quad_sum + SUB_CNT_W'(u_pool.prefetch_cnt_r)))
  );

  // reachability, in the cover task after the pool has first been filled at the fastest rate
  localparam logic [SUB_RSV_W-1:0] RSV_MAX = '1;

  logic emptied_r;
  logic fill_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emptied_r <= 1'b0;
    end else if (o_free_cells == '0) begin
      emptied_r <= 1'b1;
    end
  end

  assign fill_step = !i_read_free_valid && !i_walk_free_valid && (i_ret_cells == '0) &&
      (i_take == (u_props.reserved_in != '0)) &&
      (32'(i_rsv_cells) == ((32'(o_avail) > 32'(RSV_MAX)) ? 32'(RSV_MAX) : 32'(o_avail)));

  if (FILL) begin : g_fill
    bnt_fv_assume u_as_fill (.i_ok(!i_rst_n || emptied_r || fill_step));
  end

  bnt_fv_cover u_c_empty (.i_ok(i_rst_n && (o_free_cells == '0)));
  bnt_fv_cover u_c_last_take (.i_ok(i_rst_n && i_take && (o_free_cells == SUB_CNT_W'(1))));
  bnt_fv_cover u_c_two_frees (
      .i_ok(i_rst_n && i_read_free_valid && i_walk_free_valid && (o_free_cells == '0))
  );
  bnt_fv_cover u_c_free_to_bitmap (
      .i_ok(i_rst_n && i_read_free_valid && i_walk_free_valid && !u_pool.walk_to_prefetch)
  );

endmodule
