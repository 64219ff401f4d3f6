module bnt_trk
  import bnt_pkg::*;
#(
    parameter  int NTRK = NUM_TRK,
    localparam int TW   = $clog2(NTRK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation
    input  logic          i_alloc_valid,
    output logic          o_alloc_ready,
    input  seg_t          i_alloc_seg,
    output logic [TW-1:0] o_alloc_idx,

    // live state
    output trk_t            o_trk   [NTRK],
    output logic [NTRK-1:0] o_cready,

    // snoop cam port
    input  logic               i_scam_valid,
    input  logic [LADDR_W-1:0] i_scam_laddr,
    output logic [   NTRK-1:0] o_scam_match,

    // read lookup port
    input  logic               i_rlook_valid,
    output logic               o_rlook_ready,
    input  logic [LADDR_W-1:0] i_rlook_laddr,
    output logic               o_rlook_done,
    output logic               o_rlook_hit,
    output logic [     TW-1:0] o_rlook_idx,

    // segment data written
    input logic              i_wseg_done,
    input logic [    TW-1:0] i_wseg_idx,
    input logic [SLOT_W-1:0] i_wseg_slot,
    input logic [STRB_W-1:0] i_wseg_mask,
    input logic              i_wseg_poison,

    // request side
    input logic                 i_issue_valid,
    input logic    [    TW-1:0] i_issue_idx,
    input req_op_e              i_issue_op,
    input logic                 i_issue_old_new,
    input logic    [SLOT_W-1:0] i_issue_old_slot,
    input logic                 i_beonly_valid,
    input logic    [    TW-1:0] i_beonly_idx,
    input logic                 i_grant_valid,
    input logic    [    TW-1:0] i_grant_idx,
    input logic                 i_grantd_valid,
    input logic    [    TW-1:0] i_grantd_idx,
    input logic                 i_grantd_poison,

    // snoop
    input logic          i_loss_valid,
    input logic [TW-1:0] i_loss_idx,
    input logic          i_rereq_valid,
    input logic [TW-1:0] i_rereq_idx,

    // ordering
    input logic            i_commit_valid,
    input logic [  TW-1:0] i_commit_idx,
    input logic            i_post_valid,
    input logic [  TW-1:0] i_post_idx,
    input logic [NTRK-1:0] i_unlink,

    // release
    output logic              o_rel_valid,
    output logic [    TW-1:0] o_rel_idx,
    output logic [SLOT_W-1:0] o_rel_data_slot,
    output logic              o_rel_old_vld,
    output logic [SLOT_W-1:0] o_rel_old_slot,

    output logic o_starve_ev
);

  localparam logic [STRB_W-1:0] MASK_FULL = '1;
  localparam logic [1:0] LOSS_STARVE = 2'd2;

  trk_t               trk_r       [NTRK];
  trk_t               trk_nxt     [NTRK];
  logic [     TW-1:0] pred_r      [NTRK];
  logic [     TW-1:0] pred_nxt    [NTRK];

  logic [LADDR_W-1:0] laddr       [NTRK];
  logic [   NTRK-1:0] act_vec;
  logic [   NTRK-1:0] tail_vec;
  logic [   NTRK-1:0] wait_vec;
  logic [   NTRK-1:0] rel_cand;

  logic               free_vld;
  logic [     TW-1:0] free_idx;
  logic               alloc_go;
  logic               rel_valid;
  logic [     TW-1:0] rel_idx;

  logic               link_valid;
  logic [     TW-1:0] link_idx;
  logic               link_hit;
  logic [     TW-1:0] link_pred;
  logic [   NTRK-1:0] tail_clr;

  logic [   NTRK-1:0] starve_set;
  logic               starve_ev_r;

  // table views
  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      laddr[i]    = trk_r[i].laddr;
      act_vec[i]  = trk_r[i].act;
      tail_vec[i] = trk_r[i].tail;
      wait_vec[i] = trk_r[i].wait_pred;
      rel_cand[i] = trk_r[i].act && trk_r[i].posted && trk_r[i].unlinked;
    end
  end

  // free pool and release pick
  bnt_trk_pool #(
      .NTRK(NTRK)
  ) u_pool (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_alloc_go (alloc_go),
      .o_free_vld (free_vld),
      .o_free_idx (free_idx),
      .i_rel_cand (rel_cand),
      .o_rel_valid(rel_valid),
      .o_rel_idx  (rel_idx)
  );

  // line address cam
  bnt_trk_cam #(
      .NTRK(NTRK)
  ) u_cam (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_laddr      (laddr),
      .i_act        (act_vec),
      .i_tail       (tail_vec),
      .i_wait       (wait_vec),
      .i_alloc_valid(i_alloc_valid),
      .o_alloc_ready(o_alloc_ready),
      .i_alloc_laddr(i_alloc_seg.laddr),
      .i_free_vld   (free_vld),
      .i_free_idx   (free_idx),
      .i_rlook_valid(i_rlook_valid),
      .o_rlook_ready(o_rlook_ready),
      .i_rlook_laddr(i_rlook_laddr),
      .o_rlook_done (o_rlook_done),
      .o_rlook_hit  (o_rlook_hit),
      .o_rlook_idx  (o_rlook_idx),
      .i_scam_valid (i_scam_valid),
      .i_scam_laddr (i_scam_laddr),
      .o_scam_match (o_scam_match),
      .i_rel_valid  (rel_valid),
      .i_rel_idx    (rel_idx),
      .o_link_valid (link_valid),
      .o_link_idx   (link_idx),
      .o_link_hit   (link_hit),
      .o_link_pred  (link_pred),
      .o_tail_clr   (tail_clr)
  );

  assign alloc_go = i_alloc_valid && o_alloc_ready;
  assign o_alloc_idx = free_idx;

  // tracker next state
  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      logic hit_alloc;
      logic hit_link;
      logic hit_wake;
      logic hit_rel;
      logic hit_wseg;
      logic hit_issue;
      logic hit_upg;
      logic hit_beonly;
      logic hit_grant;
      logic hit_grantd;
      logic hit_loss;
      logic hit_rereq;
      logic hit_commit;
      logic hit_post;
      logic upg_now;
      logic starved_now;
      logic [1:0] losses_now;

      hit_alloc = alloc_go && (free_idx == TW'(i));
      hit_link = link_valid && (link_idx == TW'(i));
      hit_wake = rel_valid && trk_r[i].wait_pred && (pred_r[i] == rel_idx) && !hit_link;
      hit_rel = rel_valid && (rel_idx == TW'(i));
      hit_wseg = i_wseg_done && (i_wseg_idx == TW'(i));
      hit_issue = i_issue_valid && (i_issue_idx == TW'(i));
      hit_upg = hit_issue && (trk_r[i].own == OWN_HELD) && (i_issue_op == REQ_OWN_D);
      hit_beonly = i_beonly_valid && (i_beonly_idx == TW'(i));
      hit_grantd = i_grantd_valid && (i_grantd_idx == TW'(i));
      hit_grant = (i_grant_valid && (i_grant_idx == TW'(i))) || hit_grantd;
      hit_loss = i_loss_valid && (i_loss_idx == TW'(i));
      hit_rereq = i_rereq_valid && (i_rereq_idx == TW'(i));
      hit_commit = i_commit_valid && (i_commit_idx == TW'(i));
      hit_post = i_post_valid && (i_post_idx == TW'(i));

      trk_nxt[i] = trk_r[i];
      pred_nxt[i] = pred_r[i];
      starve_set[i] = 1'b0;

      // same-line links
      if (tail_clr[i]) begin
        trk_nxt[i].tail = 1'b0;
      end
      if (hit_link) begin
        trk_nxt[i].wait_pred = link_hit;
        pred_nxt[i] = link_pred;
      end else if (hit_wake) begin
        trk_nxt[i].wait_pred = 1'b0;
      end

      // ownership
      upg_now = trk_r[i].upg || hit_upg;
      if (hit_loss) begin
        trk_nxt[i].own = upg_now ? OWN_PEND : OWN_IDLE;
        trk_nxt[i].upg = 1'b0;
      end else if (hit_grant) begin
        trk_nxt[i].own = OWN_HELD;
        trk_nxt[i].upg = 1'b0;
      end else if (hit_upg) begin
        trk_nxt[i].upg = 1'b1;
      end else if (hit_issue) begin
        trk_nxt[i].own = OWN_PEND;
      end

      if (hit_issue && i_issue_old_new) begin
        trk_nxt[i].old_vld  = 1'b1;
        trk_nxt[i].old_slot = i_issue_old_slot;
      end
      if (hit_beonly) begin
        trk_nxt[i].be_only = 1'b1;
      end

      // old data
      if (hit_loss) begin
        trk_nxt[i].old_here = 1'b0;
      end else if (hit_grantd) begin
        trk_nxt[i].old_here = 1'b1;
        trk_nxt[i].opoison  = i_grantd_poison;
      end

      // losses and starvation
      losses_now  = trk_r[i].losses;
      starved_now = trk_r[i].starved;
      if (hit_loss) begin
        if (losses_now != LOSS_STARVE) begin
          losses_now = losses_now + 2'd1;
        end
        starve_set[i] = !starved_now && (losses_now == LOSS_STARVE);
        starved_now = starved_now || (losses_now == LOSS_STARVE);
        trk_nxt[i].rereq_wait = 1'b1;
      end else if (hit_rereq) begin
        trk_nxt[i].rereq_wait = 1'b0;
      end
      trk_nxt[i].losses  = losses_now;
      trk_nxt[i].starved = starved_now;

      // segment data
      if (hit_wseg) begin
        trk_nxt[i].data_done = 1'b1;
        trk_nxt[i].data_slot = i_wseg_slot;
        trk_nxt[i].full      = (i_wseg_mask == MASK_FULL);
        trk_nxt[i].wpoison   = i_wseg_poison;
        // a line with a loss takes byte enables and never upgrades, so its second loss
        // cannot fall during an upgrade and leave it starved with an OWN_D outstanding
        if (trk_r[i].covered && (i_wseg_mask != MASK_FULL)) begin
          if (losses_now == '0) begin
            trk_nxt[i].need_d = 1'b1;
          end else begin
            trk_nxt[i].be_only = 1'b1;
          end
        end
      end

      // ordering
      if (hit_commit) begin
        trk_nxt[i].committed = 1'b1;
      end
      if (hit_post) begin
        trk_nxt[i].posted = 1'b1;
      end
      if (i_unlink[i]) begin
        trk_nxt[i].unlinked = 1'b1;
      end

      // release
      if (hit_rel) begin
        trk_nxt[i].act       = 1'b0;
        trk_nxt[i].tail      = 1'b0;
        trk_nxt[i].wait_pred = 1'b0;
        trk_nxt[i].own       = OWN_IDLE;
      end

      // allocation
      if (hit_alloc) begin
        trk_nxt[i]           = '0;
        trk_nxt[i].act       = 1'b1;
        trk_nxt[i].laddr     = i_alloc_seg.laddr;
        trk_nxt[i].chain     = i_alloc_seg.chain;
        trk_nxt[i].burst     = i_alloc_seg.burst;
        trk_nxt[i].relaxed   = i_alloc_seg.relaxed;
        trk_nxt[i].stash     = i_alloc_seg.stash;
        trk_nxt[i].core      = i_alloc_seg.core;
        trk_nxt[i].covered   = i_alloc_seg.covered;
        trk_nxt[i].last      = i_alloc_seg.last;
        trk_nxt[i].need_d    = !i_alloc_seg.covered;
        trk_nxt[i].tail      = 1'b1;
        trk_nxt[i].wait_pred = 1'b1;
        trk_nxt[i].own       = OWN_IDLE;
      end
    end
  end

  // tracker registers, slots and line fields left unreset
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NTRK; i++) begin
      trk_r[i]  <= trk_nxt[i];
      pred_r[i] <= pred_nxt[i];
      if (!i_rst_n) begin
        trk_r[i].act        <= 1'b0;
        trk_r[i].tail       <= 1'b0;
        trk_r[i].wait_pred  <= 1'b0;
        trk_r[i].own        <= OWN_IDLE;
        trk_r[i].need_d     <= 1'b0;
        trk_r[i].upg        <= 1'b0;
        trk_r[i].old_vld    <= 1'b0;
        trk_r[i].old_here   <= 1'b0;
        trk_r[i].data_done  <= 1'b0;
        trk_r[i].full       <= 1'b0;
        trk_r[i].be_only    <= 1'b0;
        trk_r[i].wpoison    <= 1'b0;
        trk_r[i].opoison    <= 1'b0;
        trk_r[i].losses     <= '0;
        trk_r[i].starved    <= 1'b0;
        trk_r[i].rereq_wait <= 1'b0;
        trk_r[i].committed  <= 1'b0;
        trk_r[i].posted     <= 1'b0;
        trk_r[i].unlinked   <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_ev_r <= 1'b0;
    end else begin
      starve_ev_r <= |starve_set;
    end
  end

  assign o_starve_ev = starve_ev_r;

  // live outputs
  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      o_trk[i] = trk_r[i];
      o_cready[i] = trk_r[i].act && (trk_r[i].own == OWN_HELD) && !trk_r[i].upg &&
          trk_r[i].data_done && !trk_r[i].committed &&
          (trk_r[i].full || (trk_r[i].need_d && trk_r[i].old_here) || trk_r[i].be_only);
    end
  end

  // release to the buffer
  assign o_rel_valid = rel_valid;
  assign o_rel_idx = rel_idx;
  assign o_rel_data_slot = trk_r[rel_idx].data_slot;
  assign o_rel_old_vld = trk_r[rel_idx].old_vld;
  assign o_rel_old_slot = trk_r[rel_idx].old_slot;

  // one requesting or owning tracker per line, checked when a request issues
  function automatic logic line_busy_elsewhere(input logic [TW-1:0] idx);
    logic busy;
    busy = 1'b0;
    for (int i = 0; i < NTRK; i++) begin
      if ((TW'(i) != idx) && trk_r[i].act && (trk_r[i].own != OWN_IDLE) &&
          (trk_r[i].laddr == trk_r[idx].laddr)) begin
        busy = 1'b1;
      end
    end
    return busy;
  endfunction

  a_issue_line_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> !line_busy_elsewhere(
      i_issue_idx
  ));

  // handshakes and events
  a_alloc_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_go |-> !trk_r[free_idx].act);
  a_alloc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_alloc_valid && !o_alloc_ready |=> i_alloc_valid && $stable(
      i_alloc_seg
  ));
  a_wseg_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wseg_done |-> trk_r[i_wseg_idx].act);
  a_issue_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> trk_r[i_issue_idx].act);
  a_issue_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> i_issue_op != REQ_RD_ONCE);
  a_issue_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> !trk_r[i_issue_idx].wait_pred && !trk_r[i_issue_idx].rereq_wait);
  a_issue_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> trk_r[i_issue_idx].own == OWN_IDLE ||
      (trk_r[i_issue_idx].own == OWN_HELD && !trk_r[i_issue_idx].upg && i_issue_op == REQ_OWN_D));
  a_beonly_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beonly_valid |-> trk_r[i_beonly_idx].act);
  a_grant_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid |-> trk_r[i_grant_idx].act &&
      (trk_r[i_grant_idx].own == OWN_PEND || trk_r[i_grant_idx].upg));
  a_loss_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loss_valid |-> trk_r[i_loss_idx].act && trk_r[i_loss_idx].own == OWN_HELD);
  a_grantd_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grantd_valid |-> trk_r[i_grantd_idx].act &&
      (trk_r[i_grantd_idx].own == OWN_PEND || trk_r[i_grantd_idx].upg));
  a_grants_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_grant_valid && i_grantd_valid |-> i_grant_idx != i_grantd_idx);
  a_loss_not_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loss_valid && i_grant_valid |-> i_loss_idx != i_grant_idx);
  a_loss_not_grantd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loss_valid && i_grantd_valid |-> i_loss_idx != i_grantd_idx);
  a_loss_not_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loss_valid && i_commit_valid |-> i_loss_idx != i_commit_idx);
  a_loss_not_rereq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loss_valid && i_rereq_valid |-> i_loss_idx != i_rereq_idx);
  a_commit_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid |-> trk_r[i_commit_idx].act && (o_cready[i_commit_idx] ||
      (i_grant_valid && i_grant_idx == i_commit_idx && trk_r[i_commit_idx].starved) ||
      (i_wseg_done && i_wseg_idx == i_commit_idx && i_wseg_mask == MASK_FULL)));
  a_post_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_post_valid |-> trk_r[i_post_idx].act && trk_r[i_post_idx].committed);
  a_unlink_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_unlink & ~act_vec) == '0);

  // release and links
  // a read that copies the line pins the line's data slot in bnt_buf, not the tracker, so
  // release never waits for a read
  a_rel_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid |-> trk_r[o_rel_idx].act && trk_r[o_rel_idx].posted &&
      trk_r[o_rel_idx].unlinked);
  a_rel_posted_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_post_valid |=> !(o_rel_valid && o_rel_idx == $past(
      i_post_idx
  )));
  a_link_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_valid |-> trk_r[link_idx].act && trk_r[link_idx].wait_pred);
  a_link_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_valid && link_hit |-> link_pred != link_idx &&
      trk_r[link_pred].laddr == trk_r[link_idx].laddr);

  // the commit queue reads a committed line's slots and line fields until it posts, so no
  // event that writes them may reach a committed tracker
  a_committed_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_grant_valid && trk_r[i_grant_idx].committed) &&
      !(i_grantd_valid && trk_r[i_grantd_idx].committed));
  a_committed_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_loss_valid |-> !trk_r[i_loss_idx].committed);
  a_committed_no_wseg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wseg_done |-> !trk_r[i_wseg_idx].committed);
  a_committed_no_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_issue_valid && trk_r[i_issue_idx].committed) &&
      !(i_beonly_valid && trk_r[i_beonly_idx].committed));

  generate
    for (genvar g = 0; g < NTRK; g++) begin : g_inv
      a_wait_idle :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          trk_r[g].act && trk_r[g].wait_pred |-> trk_r[g].own == OWN_IDLE);
    end
  endgenerate

endmodule
