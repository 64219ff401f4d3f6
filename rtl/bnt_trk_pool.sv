module bnt_trk_pool
  import bnt_pkg::*;
#(
    parameter  int NTRK = 128,
    localparam int TW   = $clog2(NTRK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation
    input  logic          i_alloc_go,
    output logic          o_free_vld,
    output logic [TW-1:0] o_free_idx,

    // release candidates
    input logic [NTRK-1:0] i_rel_cand,

    output logic          o_rel_valid,
    output logic [TW-1:0] o_rel_idx
);

  localparam int GROUP = (NTRK < 16) ? NTRK : 16;
  localparam int NGROUP = NTRK / GROUP;
  localparam int GW = (NGROUP > 1) ? $clog2(NGROUP) : 1;
  localparam int MW = $clog2(GROUP);

  logic [  NTRK-1:0] free_r;
  logic              pf_vld_r;
  logic [    TW-1:0] pf_idx_r;
  logic              spare_vld_r;
  logic [    TW-1:0] spare_idx_r;
  logic              pf_load;
  logic [NGROUP-1:0] group_r;
  logic [    GW-1:0] group_idx_r;

  logic [ GROUP-1:0] members;
  logic              fill;
  logic              pick_vld;
  logic [    MW-1:0] pick_member;
  logic [  NTRK-1:0] pick_clear;
  logic [    TW-1:0] free_pick;
  logic [NGROUP-1:0] group_any;
  logic [NGROUP-1:0] group_last;
  logic [NGROUP-1:0] group_rel;
  logic [NGROUP-1:0] group_avail;
  logic [    GW-1:0] rel_group;
  logic [NGROUP-1:0] group_nxt;
  logic [    GW-1:0] group_idx_nxt;

  logic [  NTRK-1:0] rel_cand;
  logic [  NTRK-1:0] rel_gnt;
  logic              rel_gnt_vld;
  logic [    TW-1:0] rel_gnt_idx;
  logic              rel_vld_r;
  logic [    TW-1:0] rel_idx_r;

  // pick within the registered group
  // The free pool is searched in two levels so that no 128-wide pick sits in one cycle. The
  // group chosen in the previous cycle always holds a free tracker, because the choice skips a
  // group whose last free tracker is picked in that cycle.
  always_comb begin
    members = '0;
    for (int g = 0; g < NGROUP; g++) begin
      if (group_r[g]) begin
        members = members | free_r[g*GROUP+:GROUP];
      end
    end
    pick_member = '0;
    for (int m = GROUP - 1; m >= 0; m--) begin
      if (members[m]) begin
        pick_member = MW'(m);
      end
    end
  end

  assign fill = !spare_vld_r;
  assign pick_vld = fill && (|members);

  if (NGROUP > 1) begin : g_group_idx
    assign free_pick = {group_idx_r, pick_member};
    assign rel_group = o_rel_idx[TW-1:MW];
  end else begin : g_group_one
    logic unused_group_idx;
    assign unused_group_idx = ^group_idx_r;
    assign free_pick = TW'(pick_member);
    assign rel_group = '0;
  end

  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      pick_clear[i] = pick_vld && group_r[i/GROUP] && (pick_member == MW'(i % GROUP));
    end
  end

  // next group, lowest first
  always_comb begin
    for (int g = 0; g < NGROUP; g++) begin
      group_any[g] = |free_r[g*GROUP+:GROUP];
      group_last[g] = $onehot(free_r[g*GROUP+:GROUP]);
      group_rel[g] = o_rel_valid && (rel_group == GW'(g));
      group_avail[g] = (group_any[g] && !(group_r[g] && pick_vld && group_last[g])) || group_rel[g];
    end
    group_nxt = group_r;
    group_idx_nxt = group_idx_r;
    for (int g = NGROUP - 1; g >= 0; g--) begin
      if (group_avail[g]) begin
        group_nxt = NGROUP'(1) << g;
        group_idx_nxt = GW'(g);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r     <= NGROUP'(1);
      group_idx_r <= '0;
    end else begin
      group_r     <= group_nxt;
      group_idx_r <= group_idx_nxt;
    end
  end

  // free vector
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= {{(NTRK - 2) {1'b1}}, 2'b00};
    end else begin
      for (int i = 0; i < NTRK; i++) begin
        if (pick_clear[i]) begin
          free_r[i] <= 1'b0;
        end else if (o_rel_valid && (o_rel_idx == TW'(i))) begin
          free_r[i] <= 1'b1;
        end
      end
    end
  end

  // two prefetched free trackers
  // The head entry is the allocation index. A pick is made only while the spare entry is empty,
  // which still gives one tracker a cycle.
  assign pf_load = !pf_vld_r || i_alloc_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_vld_r <= 1'b1;
      pf_idx_r <= '0;
    end else if (pf_load) begin
      if (spare_vld_r) begin
        pf_vld_r <= 1'b1;
        pf_idx_r <= spare_idx_r;
      end else begin
        pf_vld_r <= pick_vld;
        pf_idx_r <= free_pick;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_vld_r <= 1'b1;
      spare_idx_r <= TW'(1);
    end else if (pf_load && spare_vld_r) begin
      spare_vld_r <= 1'b0;
    end else if (!pf_load && pick_vld) begin
      spare_vld_r <= 1'b1;
      spare_idx_r <= free_pick;
    end
  end

  assign o_free_vld = pf_vld_r;
  assign o_free_idx = pf_idx_r;

  // release pick, one cycle ahead
  // The tracker picked in the previous cycle is released in this one and is still a
  // candidate, so it is masked.
  always_comb begin
    rel_cand = i_rel_cand;
    if (rel_vld_r) begin
      rel_cand[rel_idx_r] = 1'b0;
    end
  end

  bnt_rr_arb #(
      .N(NTRK)
  ) u_rel_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rel_cand),
      .i_advance  (rel_gnt_vld),
      .o_gnt      (rel_gnt),
      .o_gnt_valid(rel_gnt_vld),
      .o_gnt_idx  (rel_gnt_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_vld_r <= 1'b0;
      rel_idx_r <= '0;
    end else begin
      rel_vld_r <= rel_gnt_vld;
      rel_idx_r <= rel_gnt_idx;
    end
  end

  // a picked tracker is always released, since a read never keeps it
  assign o_rel_valid = rel_vld_r;
  assign o_rel_idx   = rel_idx_r;

  logic unused_gnt;
  assign unused_gnt = ^rel_gnt;

  // free pool invariants
  a_pf_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_vld_r |-> !free_r[pf_idx_r]);
  a_alloc_has_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_go |-> pf_vld_r);
  a_rel_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rel_valid |-> !free_r[o_rel_idx]);
  a_rel_not_prefetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid && pf_vld_r |-> o_rel_idx != pf_idx_r);
  a_rel_not_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid && spare_vld_r |-> o_rel_idx != spare_idx_r);
  a_spare_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      spare_vld_r |-> !free_r[spare_idx_r] && (!pf_vld_r || spare_idx_r != pf_idx_r));
  a_spare_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_vld_r |-> pf_vld_r);
  a_group_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(group_r));
  a_group_holds_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|free_r) && !spare_vld_r |-> |members);

endmodule
