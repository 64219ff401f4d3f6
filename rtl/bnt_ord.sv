module bnt_ord
  import bnt_pkg::*;
#(
    parameter int NTRK = NUM_TRK,
    parameter int NCHAIN = NUM_CHAIN,
    parameter int CQD = CQ_DEPTH,
    localparam int TW = $clog2(NTRK),
    localparam int CW = $clog2(NCHAIN)
) (
    input logic i_clk,
    input logic i_rst_n,

    // tracker state
    input trk_t            i_trk   [NTRK],
    input logic [NTRK-1:0] i_cready,

    // allocation
    input logic          i_alloc_done,
    input logic [TW-1:0] i_alloc_idx,
    input logic [CW-1:0] i_alloc_chain,
    input logic          i_alloc_relaxed,

    // snoop commit block
    input logic [NTRK-1:0] i_snp_blk,

    // grants for starved heads
    input  logic          i_grant_valid,
    input  logic [TW-1:0] i_grant_idx,
    input  logic          i_starve_take,
    output logic          o_starve_ok,
    output logic          o_starve_commit,
    output logic [TW-1:0] o_starve_idx,

    // segment writes, for cut-through
    input logic              i_wseg_done,
    input logic [    TW-1:0] i_wseg_idx,
    input logic [STRB_W-1:0] i_wseg_mask,
    input logic              i_wseg_poison,
    input logic [DATA_W-1:0] i_wseg_data,

    // chain state
    output logic [NTRK-1:0] o_head,
    output logic [NTRK-1:0] o_unlink,

    // commit and post events
    output logic               o_commit_valid,
    output logic [     TW-1:0] o_commit_idx,
    output logic [BURST_W-1:0] o_commit_burst,
    output logic               o_post_valid,
    output logic [     TW-1:0] o_post_idx,
    output logic [BURST_W-1:0] o_post_burst,

    // buffer read
    output logic              o_cbuf_req,
    output logic [SLOT_W-1:0] o_cbuf_slot,
    input  logic              i_cbuf_gnt,
    input  logic [DATA_W-1:0] i_buf_rdata,
    input  logic [STRB_W-1:0] i_buf_rmask,

    // host write data channel
    output logic                  o_hp_wd_valid,
    input  logic                  i_hp_wd_ready,
    output wd_op_e                o_hp_wd_op,
    output logic   [HP_TAG_W-1:0] o_hp_wd_tag,
    output logic   [ LADDR_W-1:0] o_hp_wd_addr,
    output logic   [  STRB_W-1:0] o_hp_wd_be,
    output logic   [  CORE_W-1:0] o_hp_wd_core,
    output logic                  o_hp_wd_poison,
    output logic   [  DATA_W-1:0] o_hp_wd_data,

    // counters
    output logic o_stash_ev,
    output logic o_poison_ev
);

  localparam int CNT_W = $clog2(CQD + 1);
  localparam int ROOM_W = CNT_W + 1;

  // tracker vectors
  logic [   NTRK-1:0] committed;
  logic [   NTRK-1:0] relaxed;
  logic [   NTRK-1:0] starve_rdy;
  logic [   NTRK-1:0] burst_bit           [BURST_W];
  logic [   NTRK-1:0] live;
  logic [   NTRK-1:0] held;
  logic [   NTRK-1:0] flag_vec;

  // registered inputs of the commit select
  logic [   NTRK-1:0] cready_r;
  logic [     TW-1:0] grant_idx_r;

  // chains
  logic [ NCHAIN-1:0] head_vld;
  logic [     TW-1:0] head_idx            [ NCHAIN];
  logic [   NTRK-1:0] head_onehot         [ NCHAIN];
  logic [BURST_W-1:0] head_burst          [ NCHAIN];
  logic [ NCHAIN-1:0] head_ready;
  logic [ NCHAIN-1:0] head_live;
  logic [ NCHAIN-1:0] take;

  // strict arbiter
  logic [ NCHAIN-1:0] strict_gnt;
  logic               strict_any;
  logic               strict_live;
  logic               strict_pick;
  logic [     CW-1:0] unused_strict_chain;
  logic [     TW-1:0] strict_idx;
  logic [BURST_W-1:0] strict_burst;

  // relaxed arbiter
  logic [   NTRK-1:0] rlx_cand;
  logic [   NTRK-1:0] rlx_ok;
  logic               rlx_valid;
  logic [     TW-1:0] rlx_idx;
  logic [   NTRK-1:0] rlx_onehot;

  // starved grant and cut-through
  logic               starve_grant;
  logic [     CW-1:0] grant_chain;
  logic               starve_sel_r;
  logic [ NCHAIN-1:0] starve_take_r;
  logic [BURST_W-1:0] starve_burst;
  logic               starve_sel;
  logic               cut_ok;
  logic [   NTRK-1:0] cut_state;
  logic [ NCHAIN-1:0] cut_head;
  logic [BURST_W-1:0] cut_burst;
  logic               cut_free;
  logic               cut_sel;
  logic               strict_sel;
  logic               rlx_sel;
  logic               strict_free;
  logic               rlx_free;
  logic [ NCHAIN-1:0] take_free;
  logic [     TW-1:0] free_idx;
  logic [BURST_W-1:0] free_burst;

  // commit queue room
  logic [  CNT_W-1:0] cq_count;
  logic [  CNT_W-1:0] resv_r;
  logic [ ROOM_W-1:0] used_r;
  logic               ordinary_sel;
  logic               room;
  logic               last_taken;
  logic               hold;

  // tracker vectors
  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      committed[i] = i_trk[i].committed;
      relaxed[i] = i_trk[i].relaxed;
      starve_rdy[i] = !i_trk[i].committed && i_trk[i].starved && i_trk[i].data_done &&
          (i_trk[i].full || i_trk[i].be_only);
      held[i] = (i_trk[i].own == OWN_HELD);
      for (int b = 0; b < BURST_W; b++) begin
        burst_bit[b][i] = i_trk[i].burst[b];
      end
    end
  end

  assign live = i_cready & ~i_snp_blk;

  // The head-ready flag drops a line that has committed, lost the line or is blocked by a
  // snoop up to the cycle it is formed in, and the relaxed pick, which may commit in that
  // cycle. Only a snoop block in the pick cycle then fails the live check.
  assign flag_vec = cready_r & ~committed & held & ~i_snp_blk & ~rlx_onehot;

  // first stage
  // The ready vector formed from tracker state is registered, so the commit select starts at
  // flops. A line becomes ready to pick one cycle later, and the picked line is checked
  // against live state in the cycle it commits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cready_r    <= '0;
      grant_idx_r <= '0;
    end else begin
      cready_r    <= i_cready;
      grant_idx_r <= i_grant_idx;
    end
  end

  // chain lists
  bnt_ord_chain #(
      .NTRK  (NTRK),
      .NCHAIN(NCHAIN)
  ) u_chain (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_committed  (committed),
      .i_ready      (flag_vec),
      .i_live       (live),
      .i_alloc_done (i_alloc_done),
      .i_alloc_idx  (i_alloc_idx),
      .i_alloc_chain(i_alloc_chain),
      .o_head_vld   (head_vld),
      .o_head_idx   (head_idx),
      .o_head_ready (head_ready),
      .o_head_live  (head_live),
      .o_head       (o_head),
      .o_head_onehot(head_onehot),
      .i_take       (take_free),
      .i_hold       (hold),
      .o_unlink     (o_unlink),
      .i_grant_idx  (i_grant_idx),
      .o_grant_chain(grant_chain)
  );

  // strict commits, one chain a cycle
  bnt_rr_arb #(
      .N(NCHAIN)
  ) u_strict_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (head_ready),
      .i_advance  (strict_pick && !hold),
      .o_gnt      (strict_gnt),
      .o_gnt_valid(strict_any),
      .o_gnt_idx  (unused_strict_chain)
  );

  // burst of each chain's head
  always_comb begin
    for (int c = 0; c < NCHAIN; c++) begin
      for (int b = 0; b < BURST_W; b++) begin
        head_burst[c][b] = |(head_onehot[c] & burst_bit[b]);
      end
    end
  end

  always_comb begin
    strict_idx   = '0;
    strict_burst = '0;
    for (int c = 0; c < NCHAIN; c++) begin
      if (strict_gnt[c]) begin
        strict_idx   = strict_idx | head_idx[c];
        strict_burst = strict_burst | head_burst[c];
      end
    end
  end

  assign strict_live = |(strict_gnt & head_live);

  // relaxed lines off the head
  assign rlx_cand = relaxed & i_cready & ~o_head;
  assign rlx_ok = relaxed & i_cready & ~i_snp_blk;

  bnt_ord_rlx #(
      .NTRK(NTRK)
  ) u_rlx (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cand  (rlx_cand),
      .i_ok    (rlx_ok),
      .o_valid (rlx_valid),
      .o_idx   (rlx_idx),
      .o_onehot(rlx_onehot),
      .i_take  (rlx_sel)
  );

  // commit queue room, a reservation taken now counts
  // The queue count plus the reservations is kept in its own register, because the sum
  // arrives too late for the commit select. The other commits are formed with the room before
  // this cycle's reservation, which comes late from the request pick. A reservation of the
  // last entry then holds them in the last select.
  assign room = used_r < ROOM_W'(CQD);
  assign last_taken = i_starve_take && (used_r == ROOM_W'(CQD - 1));
  assign o_starve_ok = room;

  // a starved commit turns its reservation into an entry
  assign ordinary_sel = cut_sel || strict_sel || rlx_sel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      case ({
        ordinary_sel, i_starve_take, o_post_valid
      })
        3'b001: used_r <= used_r - 1'b1;
        3'b010, 3'b100, 3'b111: used_r <= used_r + 1'b1;
        3'b110: used_r <= used_r + ROOM_W'(2);
        default: used_r <= used_r;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_r <= '0;
    end else if (i_starve_take && !starve_sel) begin
      resv_r <= resv_r + 1'b1;
    end else if (!i_starve_take && starve_sel) begin
      resv_r <= resv_r - 1'b1;
    end
  end

  // starved head goes first, in the cycle after its grant
  // Whether the grant names a starved head, and its chain, are registered in the grant's
  // cycle, so the commit and bnt_snp's view of it start at flops. A starved line requests
  // only as its chain's head and cannot commit before it holds the line, so it is still the
  // head in the cycle after. A snoop that decides in that cycle does not stop the commit, and
  // is answered WB_PEND.
  assign starve_grant = i_grant_valid && starve_rdy[i_grant_idx] && o_head[i_grant_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_sel_r  <= 1'b0;
      starve_take_r <= '0;
    end else begin
      starve_sel_r <= starve_grant;
      for (int c = 0; c < NCHAIN; c++) begin
        starve_take_r[c] <= starve_grant && (grant_chain == CW'(c));
      end
    end
  end

  assign starve_sel = starve_sel_r;
  assign starve_burst = i_trk[grant_idx_r].burst;
  assign o_starve_commit = starve_sel;
  assign o_starve_idx = grant_idx_r;

  // cut-through of a whole head line on its segment write
  // Each chain compares its registered head with the segment's index, so the index selects
  // no tracker state and the chain that moves is known without a decode.
  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      cut_state[i] = held[i] && !i_trk[i].upg && !committed[i] && !i_snp_blk[i];
    end
    for (int c = 0; c < NCHAIN; c++) begin
      cut_head[c] = head_vld[c] && (head_idx[c] == i_wseg_idx) && |(head_onehot[c] & cut_state);
    end
  end

  assign cut_ok = i_wseg_done && (|cut_head) && (&i_wseg_mask) && (cq_count == '0) && room;

  // one commit a cycle, formed as if no reservation came
  // A strict pick that fails its live check leaves the cycle without a commit. The arbiter
  // still moves past it, so a stale flag costs one pick per round.
  assign cut_free = cut_ok && !starve_sel;
  assign strict_pick = strict_any && room && !cut_ok && !starve_sel;
  assign strict_free = strict_pick && strict_live;
  assign rlx_free = rlx_valid && room && !cut_ok && !strict_any && !starve_sel;
  assign hold = last_taken && !starve_sel;
  assign cut_sel = cut_free && !hold;
  assign strict_sel = strict_free && !hold;
  assign rlx_sel = rlx_free && !hold;

  always_comb begin
    cut_burst = '0;
    for (int c = 0; c < NCHAIN; c++) begin
      if (cut_head[c]) begin
        cut_burst = cut_burst | head_burst[c];
      end
    end
  end

  always_comb begin
    free_idx = rlx_idx;
    for (int b = 0; b < BURST_W; b++) begin
      free_burst[b] = |(burst_bit[b] & rlx_onehot);
    end
    if (cut_ok) begin
      free_idx   = i_wseg_idx;
      free_burst = cut_burst;
    end else if (strict_any) begin
      free_idx   = strict_idx;
      free_burst = strict_burst;
    end
  end

  // the reservation selects last
  assign o_commit_valid = starve_sel || ((cut_free || strict_free || rlx_free) && !last_taken);
  assign o_commit_idx   = starve_sel ? grant_idx_r : free_idx;
  assign o_commit_burst = starve_sel ? starve_burst : free_burst;

  // chain heads that move with this commit
  always_comb begin
    for (int c = 0; c < NCHAIN; c++) begin
      take_free[c] = head_vld[c] && (
          starve_take_r[c] ||
          (cut_free && cut_head[c]) ||
          (strict_pick && strict_gnt[c] && head_live[c]) ||
          (rlx_free && |(head_onehot[c] & rlx_onehot)));
    end
  end

  assign take = take_free & {NCHAIN{!hold}};

  // commit queue and write data
  bnt_ord_cq #(
      .NTRK(NTRK),
      .CQD (CQD)
  ) u_cq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_trk         (i_trk),
      .i_push        (starve_sel || strict_sel || rlx_sel),
      .i_push_idx    (o_commit_idx),
      .o_count       (cq_count),
      .i_cut         (cut_sel),
      .i_cut_idx     (i_wseg_idx),
      .i_cut_poison  (i_wseg_poison),
      .i_cut_data    (i_wseg_data),
      .o_cbuf_req    (o_cbuf_req),
      .o_cbuf_slot   (o_cbuf_slot),
      .i_cbuf_gnt    (i_cbuf_gnt),
      .i_buf_rdata   (i_buf_rdata),
      .i_buf_rmask   (i_buf_rmask),
      .o_hp_wd_valid (o_hp_wd_valid),
      .i_hp_wd_ready (i_hp_wd_ready),
      .o_hp_wd_op    (o_hp_wd_op),
      .o_hp_wd_tag   (o_hp_wd_tag),
      .o_hp_wd_addr  (o_hp_wd_addr),
      .o_hp_wd_be    (o_hp_wd_be),
      .o_hp_wd_core  (o_hp_wd_core),
      .o_hp_wd_poison(o_hp_wd_poison),
      .o_hp_wd_data  (o_hp_wd_data),
      .o_post_valid  (o_post_valid),
      .o_post_idx    (o_post_idx),
      .o_post_burst  (o_post_burst),
      .o_stash_ev    (o_stash_ev),
      .o_poison_ev   (o_poison_ev)
  );

  // one commit a cycle
  a_commit_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {starve_sel, cut_sel, strict_sel, rlx_sel}
  ));

  // the chain compare finds the line that the segment's index names
  a_cut_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wseg_done |-> (|cut_head) == (o_head[i_wseg_idx] && (i_trk[i_wseg_idx].own == OWN_HELD) &&
      !i_trk[i_wseg_idx].upg && !i_snp_blk[i_wseg_idx]));
  a_cut_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cut_sel |-> o_commit_burst == i_trk[i_wseg_idx].burst);

  // live-ready, or the starved grant, or the cut-through head
  a_commit_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_commit_valid |-> starve_sel || cut_sel ||
      (i_cready[o_commit_idx] && !i_snp_blk[o_commit_idx]));

  // a picked head commits only when ready by the registered flag and live
  a_strict_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    strict_sel |-> (strict_gnt & head_ready & head_live) != '0);

  // a picked head fails its live check only under a snoop block of this cycle
  a_strict_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    strict_pick && !strict_live |-> i_snp_blk[strict_idx]);

  // the strict pointer moves only past a pick that had the commit slot
  a_strict_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    strict_pick && !hold |-> room && !starve_sel && !cut_ok && !last_taken);
  a_strict_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    strict_any && (starve_sel || cut_ok || hold || !room) |=> $stable(
      u_strict_arb.mask_r
  ));

  // a strict line commits only as its chain's head
  a_commit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_commit_valid && !relaxed[o_commit_idx] |-> o_head[o_commit_idx]);

  // reservations and the queue
  a_cq_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ROOM_W'(cq_count) + ROOM_W'(resv_r)) <= ROOM_W'(CQD));
  a_used_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    used_r == ROOM_W'(cq_count) + ROOM_W'(resv_r));
  a_take_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_starve_take |-> o_starve_ok);
  a_starve_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) starve_sel |-> resv_r != '0);

  // a starved commit is its chain's head in the cycle after its grant, and goes alone
  a_starve_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) starve_sel |-> o_head[grant_idx_r]);
  for (genvar c = 0; c < NCHAIN; c++) begin : g_starve_check
    a_starve_take :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      starve_take_r[c] == (starve_sel && head_vld[c] && (head_idx[c] == grant_idx_r)));
  end
  a_starve_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    starve_sel |-> starve_rdy[grant_idx_r] && i_trk[grant_idx_r].own == OWN_HELD);
  a_starve_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_grant_valid && starve_rdy[i_grant_idx] && o_head[i_grant_idx] |=>
      starve_sel && o_commit_idx == $past(
      i_grant_idx
  ));
  a_starve_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    starve_sel |-> !(cut_sel || strict_sel || rlx_sel) && $onehot(
      take
  ));
  a_hold_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold |-> !(cut_sel || strict_sel || rlx_sel) && take == '0);

  // the line that moves a head is that head
  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take));
  // the tracker state follows the allocation
  a_alloc_relaxed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_alloc_done |=> i_trk[$past(
      i_alloc_idx
  )].relaxed == $past(
      i_alloc_relaxed
  ));

  a_take_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |take |-> o_commit_valid);

endmodule
