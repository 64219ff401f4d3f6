module bnt_feed_buf_pool
  import bnt_feed_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // admission
    input  logic [SUB_RSV_W-1:0] i_rsv_cells,
    input  logic [SUB_RSV_W-1:0] i_ret_cells,
    output logic [SUB_CNT_W-1:0] o_avail,

    // allocation
    input  logic                 i_take,
    output logic [SUB_IDX_W-1:0] o_next_idx,

    // frees
    input logic                 i_read_free_valid,
    input logic [SUB_IDX_W-1:0] i_read_free_idx,
    input logic                 i_walk_free_valid,
    input logic [SUB_IDX_W-1:0] i_walk_free_idx,

    output logic [SUB_CNT_W-1:0] o_free_cells
);

  localparam int PREFETCH = 2;
  localparam int PREFETCH_CNT_W = $clog2(PREFETCH + 1);
  localparam logic [PREFETCH_CNT_W-1:0] PREFETCH_FULL = PREFETCH_CNT_W'(PREFETCH);
  localparam int GROUP = 16;
  localparam int GROUP_W = $clog2(GROUP);
  localparam int NUM_GROUP = SUB_CELLS / GROUP;
  localparam int GROUP_IDX_W = $clog2(NUM_GROUP);
  localparam logic [SUB_CNT_W-1:0] ALL_CELLS = SUB_CNT_W'(SUB_CELLS);

  if (SUB_CELLS % GROUP != 0 || GROUP_IDX_W + GROUP_W != SUB_IDX_W) begin : g_param_check
    $error("bnt_feed_buf_pool: cells do not split into groups");
  end

  function automatic logic [SUB_CELLS-1:0] decode(input logic [SUB_IDX_W-1:0] idx);
    logic [SUB_CELLS-1:0] vec;
    vec = '0;
    vec[idx] = 1'b1;
    return vec;
  endfunction

  // state
  logic [     SUB_CELLS-1:0] free_r;
  logic [PREFETCH_CNT_W-1:0] prefetch_cnt_r;
  logic [     SUB_IDX_W-1:0] prefetch_idx_r [ PREFETCH];
  logic [     SUB_CNT_W-1:0] free_cnt_r;
  logic [     SUB_CNT_W-1:0] avail_r;

  // pick of the lowest free cell, first in each group and then across groups
  logic [     NUM_GROUP-1:0] group_any;
  logic [         GROUP-1:0] group_first    [NUM_GROUP];
  logic [       GROUP_W-1:0] group_pos      [NUM_GROUP];
  logic [     NUM_GROUP-1:0] group_win;
  logic [     SUB_CELLS-1:0] pick_onehot;
  logic [       GROUP_W-1:0] pick_pos;
  logic [     SUB_IDX_W-1:0] pick_idx;
  logic                      pick_valid;

  for (genvar g = 0; g < NUM_GROUP; g++) begin : g_group
    logic [GROUP-1:0] bits;
    logic [GROUP-1:0] fill;

    assign bits = free_r[g*GROUP+:GROUP];
    assign group_any[g] = |bits;
    assign fill = GROUP'(bnt_pkg::vector_fill_up(bnt_pkg::VECTOR_W'(bits), GROUP));
    assign group_first[g] = bits & ~(fill << 1);
    assign group_pos[g] = GROUP_W'(bnt_pkg::vector_encode(
        bnt_pkg::VECTOR_W'(group_first[g]), GROUP
    ));
    assign pick_onehot[g*GROUP+:GROUP] = group_first[g] & {GROUP{group_win[g]}};
  end

  logic [NUM_GROUP-1:0] group_fill;

  assign group_fill = NUM_GROUP'(bnt_pkg::vector_fill_up(bnt_pkg::VECTOR_W'(group_any), NUM_GROUP));
  assign group_win = group_any & ~(group_fill << 1);
  assign pick_valid = |group_any;

  always_comb begin
    pick_pos = '0;
    for (int g = 0; g < NUM_GROUP; g++) begin
      if (group_win[g]) begin
        pick_pos = pick_pos | group_pos[g];
      end
    end
  end

  assign pick_idx = {
    GROUP_IDX_W'(bnt_pkg::vector_encode(bnt_pkg::VECTOR_W'(group_win), NUM_GROUP)), pick_pos
  };

  // prefetch refill
  // Frees go straight into an open prefetch slot and the pick fills what is left, so the
  // prefetch always holds min(2, free cells) and a cell freed in one cycle can be taken in the
  // next. A reservation made on o_avail therefore always finds its cell.
  logic [PREFETCH_CNT_W-1:0] kept;
  logic [     SUB_IDX_W-1:0] kept_head;
  logic                      read_to_prefetch;
  logic                      walk_to_prefetch;
  logic                      pick_to_prefetch;
  logic [PREFETCH_CNT_W-1:0] after_read;
  logic [PREFETCH_CNT_W-1:0] after_walk;
  logic [PREFETCH_CNT_W-1:0] prefetch_cnt_nxt;
  logic [     SUB_IDX_W-1:0] new_first;
  logic [     SUB_IDX_W-1:0] new_second;
  logic [     SUB_IDX_W-1:0] prefetch_idx_nxt [PREFETCH];
  logic [     SUB_CELLS-1:0] free_nxt;

  assign kept = prefetch_cnt_r - PREFETCH_CNT_W'(i_take);
  assign kept_head = i_take ? prefetch_idx_r[1] : prefetch_idx_r[0];

  assign read_to_prefetch = i_read_free_valid && (kept < PREFETCH_FULL);
  assign after_read = kept + PREFETCH_CNT_W'(read_to_prefetch);
  assign walk_to_prefetch = i_walk_free_valid && (after_read < PREFETCH_FULL);
  assign after_walk = after_read + PREFETCH_CNT_W'(walk_to_prefetch);
  assign pick_to_prefetch = pick_valid && (after_walk < PREFETCH_FULL);
  assign prefetch_cnt_nxt = after_walk + PREFETCH_CNT_W'(pick_to_prefetch);

  always_comb begin
    if (read_to_prefetch) begin
      new_first = i_read_free_idx;
    end else if (walk_to_prefetch) begin
      new_first = i_walk_free_idx;
    end else begin
      new_first = pick_idx;
    end
    new_second = (read_to_prefetch && walk_to_prefetch) ? i_walk_free_idx : pick_idx;
  end

  always_comb begin
    prefetch_idx_nxt[0] = (kept != '0) ? kept_head : new_first;
    if (kept == PREFETCH_FULL) begin
      prefetch_idx_nxt[1] = prefetch_idx_r[1];
    end else if (kept != '0) begin
      prefetch_idx_nxt[1] = new_first;
    end else begin
      prefetch_idx_nxt[1] = new_second;
    end
  end

  // free bitmap
  always_comb begin
    free_nxt = free_r;
    if (pick_to_prefetch) begin
      free_nxt = free_nxt & ~pick_onehot;
    end
    if (i_read_free_valid && !read_to_prefetch) begin
      free_nxt = free_nxt | decode(i_read_free_idx);
    end
    if (i_walk_free_valid && !walk_to_prefetch) begin
      free_nxt = free_nxt | decode(i_walk_free_idx);
    end
  end

  // counts
  logic [1:0] freed;

  assign freed = 2'(i_read_free_valid) + 2'(i_walk_free_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= {{(SUB_CELLS - PREFETCH) {1'b1}}, {PREFETCH{1'b0}}};
      prefetch_cnt_r <= PREFETCH_FULL;
      for (int p = 0; p < PREFETCH; p++) begin
        prefetch_idx_r[p] <= SUB_IDX_W'(p);
      end
      free_cnt_r <= ALL_CELLS;
      avail_r <= ALL_CELLS;
    end else begin
      free_r <= free_nxt;
      prefetch_cnt_r <= prefetch_cnt_nxt;
      prefetch_idx_r <= prefetch_idx_nxt;
      free_cnt_r <= free_cnt_r + SUB_CNT_W'(freed) - SUB_CNT_W'(i_take);
      avail_r <= avail_r + SUB_CNT_W'(i_ret_cells) + SUB_CNT_W'(freed) - SUB_CNT_W'(i_rsv_cells);
    end
  end

  assign o_avail = avail_r;
  assign o_next_idx = prefetch_idx_r[0];
  assign o_free_cells = free_cnt_r;

  // pool invariants
  logic [SUB_CELLS-1:0] prefetched;
  logic [SUB_CELLS-1:0] held_free;

  always_comb begin
    prefetched = '0;
    for (int p = 0; p < PREFETCH; p++) begin
      if (PREFETCH_CNT_W'(p) < prefetch_cnt_r) begin
        prefetched = prefetched | decode(prefetch_idx_r[p]);
      end
    end
  end

  assign held_free = free_r | prefetched;

  a_take_prefetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> prefetch_cnt_r != '0);
  a_no_double_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> held_free[prefetch_idx_r[0]]);
  a_prefetch_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prefetch_cnt_r <= PREFETCH_FULL);
  a_prefetch_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(prefetch_cnt_r) == ((free_cnt_r >= SUB_CNT_W'(PREFETCH)) ? PREFETCH : 32'(free_cnt_r)));
  a_prefetch_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($countones(
      prefetched
  ) == 32'(prefetch_cnt_r)) && ((prefetched & free_r) == '0));
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_cnt_r) == $countones(
      free_r
  ) + 32'(prefetch_cnt_r));
  a_pick_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_to_prefetch |-> $onehot(
      pick_onehot
  ) && free_r[pick_idx]);
  a_no_double_free_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_free_valid |-> !held_free[i_read_free_idx]);
  a_no_double_free_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_free_valid |-> !held_free[i_walk_free_idx]);
  a_frees_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_read_free_valid && i_walk_free_valid |-> i_read_free_idx != i_walk_free_idx);
  a_rsv_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) SUB_CNT_W'(i_rsv_cells) <= avail_r);
  a_avail_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r <= free_cnt_r);
  a_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_cnt_r <= ALL_CELLS);
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_take, i_read_free_valid, i_walk_free_valid, i_rsv_cells, i_ret_cells}
  ));

endmodule
