// ports carry the unit's own names, so a bind connects them with .*
module bnt_ord_props
  import bnt_pkg::*;
#(
    parameter int NTRK = NUM_TRK,
    parameter int NCHAIN = NUM_CHAIN,
    parameter int CQD = CQ_DEPTH,
    parameter bit PROGRESS = 1'b0,
    localparam int TW = $clog2(NTRK),
    localparam int CW = $clog2(NCHAIN)
) (
    input logic i_clk,
    input logic i_rst_n,

    // tracker state
    /* verilator lint_off UNUSEDSIGNAL */
    // line address, slots and poison only feed the write-data path
    input trk_t            i_trk   [NTRK],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NTRK-1:0] i_cready,

    // allocation
    input logic          i_alloc_done,
    input logic [TW-1:0] i_alloc_idx,
    input logic [CW-1:0] i_alloc_chain,
    input logic          i_alloc_relaxed,

    // snoop block and grants
    input logic [NTRK-1:0] i_snp_blk,
    input logic            i_grant_valid,
    input logic [  TW-1:0] i_grant_idx,
    input logic            i_starve_take,
    input logic            o_starve_ok,
    input logic            o_starve_commit,
    input logic [  TW-1:0] o_starve_idx,

    // tracker of a starved request, free in the proof and unused in simulation
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [TW-1:0] i_take_idx,
    /* verilator lint_on UNUSEDSIGNAL */

    // segment writes
    input logic              i_wseg_done,
    input logic [    TW-1:0] i_wseg_idx,
    input logic [STRB_W-1:0] i_wseg_mask,

    // unit outputs
    input logic [NTRK-1:0] o_head,
    input logic [NTRK-1:0] o_unlink,
    input logic            o_commit_valid,
    input logic [  TW-1:0] o_commit_idx,
    input logic            o_post_valid,
    input logic [  TW-1:0] o_post_idx,

    // home and buffer handshakes
    input logic o_cbuf_req,
    input logic i_cbuf_gnt,
    input logic i_hp_wd_ready
);

  // a ready head waits two cycles for the registered vector and its ready flag, and is passed
  // over at most once by the head and once by the starved commit of every other chain
  localparam int HEAD_WAIT = 3 + 2 * (NCHAIN - 1);
  localparam int CNT_W = $clog2(NTRK + 1);
  localparam int ROOM_W = $clog2(CQD + NTRK + 1) + 1;
  localparam int WAIT_W = $clog2(HEAD_WAIT + 2);
  // the interface's bound from a commit to its write-data handshake
  localparam int AGE_LIMIT_POST = 2 * CQD + 1;
  localparam int AGE_W = $clog2(AGE_LIMIT_POST + 2);

  // per-tracker events
  logic [  NTRK-1:0] alloc_hit;
  logic [  NTRK-1:0] commit_hit;
  logic [  NTRK-1:0] post_hit;
  logic [  NTRK-1:0] wseg_hit;
  logic [  NTRK-1:0] act;

  // shadow of the tracker fields that follow this unit's events
  logic [  NTRK-1:0] committed_r;
  logic [  NTRK-1:0] posted_r;
  logic [  NTRK-1:0] unlinked_r;
  logic [  NTRK-1:0] relaxed_r;
  logic [    CW-1:0] chain_r       [  NTRK];

  /* verilator lint_off UNUSEDSIGNAL */
  // read by the proof's assumptions only
  logic [  NTRK-1:0] alloc_r;
  logic [  NTRK-1:0] act_r;
  logic [  NTRK-1:0] release_ok_r;
  logic [  NTRK-1:0] done_r;
  logic [  NTRK-1:0] full_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // allocation order per chain and commit order
  logic [  NTRK-1:0] older_r       [  NTRK];
  logic [  NTRK-1:0] before_r      [  NTRK];
  logic [  NTRK-1:0] in_chain      [NCHAIN];

  // commit queue use
  logic [  NTRK-1:0] unposted;
  logic [ CNT_W-1:0] unposted_cnt;
  logic              starve_commit;
  logic              sgrant_vld_r;
  logic [    TW-1:0] sgrant_idx_r;
  logic [ CNT_W-1:0] resv_r;
  logic [ROOM_W-1:0] room_used;

  // commit causes
  logic              live_cause;
  logic              starve_cause;
  logic              cut_cause;

  // progress
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the progress checks only
  logic              home_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  NTRK-1:0] head_ready;
  logic [WAIT_W-1:0] wait_r        [  NTRK];
  logic [ AGE_W-1:0] age_r         [  NTRK];

  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      alloc_hit[i]  = i_alloc_done && (i_alloc_idx == TW'(i));
      commit_hit[i] = o_commit_valid && (o_commit_idx == TW'(i));
      post_hit[i]   = o_post_valid && (o_post_idx == TW'(i));
      wseg_hit[i]   = i_wseg_done && (i_wseg_idx == TW'(i));
      act[i]        = i_trk[i].act;
    end
  end

  // tracker shadow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r      <= '0;
      act_r        <= '0;
      release_ok_r <= '0;
      committed_r  <= '0;
      posted_r     <= '0;
      unlinked_r   <= '0;
      relaxed_r    <= '0;
      done_r       <= '0;
      full_r       <= '0;
      for (int i = 0; i < NTRK; i++) begin
        chain_r[i] <= '0;
      end
    end else begin
      alloc_r <= alloc_hit;
      act_r   <= act;
      for (int i = 0; i < NTRK; i++) begin
        release_ok_r[i] <= i_trk[i].act && i_trk[i].posted && i_trk[i].unlinked;
        if (alloc_hit[i]) begin
          committed_r[i] <= 1'b0;
          posted_r[i]    <= 1'b0;
          unlinked_r[i]  <= 1'b0;
          relaxed_r[i]   <= i_alloc_relaxed;
          done_r[i]      <= 1'b0;
          full_r[i]      <= 1'b0;
          chain_r[i]     <= i_alloc_chain;
        end else begin
          committed_r[i] <= committed_r[i] || commit_hit[i];
          posted_r[i]    <= posted_r[i] || post_hit[i];
          unlinked_r[i]  <= unlinked_r[i] || o_unlink[i];
          if (wseg_hit[i]) begin
            done_r[i] <= 1'b1;
            full_r[i] <= &i_wseg_mask;
          end
        end
      end
    end
  end

  // lines of each chain still allocated
  always_comb begin
    for (int c = 0; c < NCHAIN; c++) begin
      for (int i = 0; i < NTRK; i++) begin
        in_chain[c][i] = act[i] && (chain_r[i] == CW'(c));
      end
    end
  end

  // older_r[j] holds the lines allocated before j in its chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < NTRK; j++) begin
        older_r[j] <= '0;
      end
    end else if (i_alloc_done) begin
      for (int j = 0; j < NTRK; j++) begin
        if (alloc_hit[j]) begin
          older_r[j] <= in_chain[i_alloc_chain] & ~alloc_hit;
        end else begin
          older_r[j] <= older_r[j] & ~alloc_hit;
        end
      end
    end
  end

  // before_r[j] holds the lines committed before j and not posted then
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < NTRK; j++) begin
        before_r[j] <= '0;
      end
    end else begin
      for (int j = 0; j < NTRK; j++) begin
        if (commit_hit[j]) begin
          before_r[j] <= committed_r & ~posted_r & ~alloc_hit;
        end else begin
          before_r[j] <= before_r[j] & ~alloc_hit;
        end
      end
    end
  end

  // a starved head granted in the previous cycle, whose commit is due now
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sgrant_vld_r <= 1'b0;
      sgrant_idx_r <= '0;
    end else begin
      sgrant_vld_r <= i_grant_valid && i_trk[i_grant_idx].starved && o_head[i_grant_idx] &&
          i_trk[i_grant_idx].data_done && (i_trk[i_grant_idx].full || i_trk[i_grant_idx].be_only);
      sgrant_idx_r <= i_grant_idx;
    end
  end

  // reservations, counted at the ports
  assign starve_commit = o_commit_valid && sgrant_vld_r && (sgrant_idx_r == o_commit_idx);
  assign unposted = committed_r & ~posted_r;
  assign unposted_cnt = CNT_W'($countones(unposted));
  assign room_used = ROOM_W'(unposted_cnt) + ROOM_W'(resv_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_r <= '0;
    end else if (i_starve_take && !starve_commit) begin
      resv_r <= resv_r + 1'b1;
    end else if (!i_starve_take && starve_commit) begin
      resv_r <= resv_r - 1'b1;
    end
  end

  // commit causes
  assign live_cause = i_cready[o_commit_idx] && !i_snp_blk[o_commit_idx];
  assign starve_cause = sgrant_vld_r && (sgrant_idx_r == o_commit_idx) && o_head[o_commit_idx];
  assign cut_cause = i_wseg_done && (i_wseg_idx == o_commit_idx) && (&i_wseg_mask) &&
      o_head[o_commit_idx] && (i_trk[o_commit_idx].own == OWN_HELD) &&
      !i_trk[o_commit_idx].upg && !i_snp_blk[o_commit_idx];

  // cycles a ready head waits, and a committed line waits for its post
  assign home_ready = i_hp_wd_ready && (i_cbuf_gnt || !o_cbuf_req);

  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      head_ready[i] = o_head[i] && i_cready[i] && !i_snp_blk[i];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NTRK; i++) begin
      if (!i_rst_n || !head_ready[i] || commit_hit[i]) begin
        wait_r[i] <= '0;
      end else if (wait_r[i] != '1) begin
        wait_r[i] <= wait_r[i] + 1'b1;
      end
      if (!i_rst_n || !unposted[i] || post_hit[i]) begin
        age_r[i] <= '0;
      end else if (age_r[i] != '1) begin
        age_r[i] <= age_r[i] + 1'b1;
      end
    end
  end

`ifdef FORMAL

  // starved requests in flight, each with its reservation
  logic [NTRK-1:0] sreq_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NTRK; i++) begin
      if (!i_rst_n || alloc_hit[i] || (i_grant_valid && (i_grant_idx == TW'(i)))) begin
        sreq_r[i] <= 1'b0;
      end else if (i_starve_take && (i_take_idx == TW'(i))) begin
        sreq_r[i] <= 1'b1;
      end
    end
  end

  // what the tracker table, the request unit and the snoop unit can present

  // bnt_trk allocates a free tracker only
  bnt_fv_assume u_as_alloc_free (.i_ok(!i_rst_n || !i_alloc_done || !act[i_alloc_idx]));

  // a segment is written once per allocation
  bnt_fv_assume u_as_wseg_once (
      .i_ok(!i_rst_n || !i_wseg_done || (act[i_wseg_idx] && !done_r[i_wseg_idx]))
  );

  // grants answer a pending request
  bnt_fv_assume u_as_grant_pend (
      .i_ok(!i_rst_n || !i_grant_valid || (act[i_grant_idx] &&
          ((i_trk[i_grant_idx].own == OWN_PEND) || i_trk[i_grant_idx].upg)))
  );

  // the home presents no grant of a line in the decision cycle of its snoop
  bnt_fv_assume u_as_grant_snoop (.i_ok(!i_rst_n || !i_grant_valid || !i_snp_blk[i_grant_idx]));

  // bnt_req takes a reservation only when offered, for an idle starved head with data
  bnt_fv_assume u_as_take_ok (.i_ok(!i_rst_n || !i_starve_take || o_starve_ok));
  bnt_fv_assume u_as_take_line (
      .i_ok(!i_rst_n || !i_starve_take || (act[i_take_idx] && i_trk[i_take_idx].starved &&
          o_head[i_take_idx] && done_r[i_take_idx] && !committed_r[i_take_idx] &&
          (i_trk[i_take_idx].own == OWN_IDLE) && !sreq_r[i_take_idx] &&
          !alloc_hit[i_take_idx] && !(i_grant_valid && (i_grant_idx == i_take_idx))))
  );

  // bnt_trk takes no loss in a grant's cycle, so a granted line holds the line in the next
  bnt_fv_assume u_as_grant_held (
      .i_ok(!i_rst_n || !sgrant_vld_r || (i_trk[sgrant_idx_r].own == OWN_HELD))
  );

  // A starved line requests through its reservation. The one other starved request is an
  // upgrade lost for the second time, and that line is neither full nor byte-enable only.
  bnt_fv_assume u_as_grant_starved (
      .i_ok(!i_rst_n || !i_grant_valid || !i_trk[i_grant_idx].starved ||
          !(i_trk[i_grant_idx].full || i_trk[i_grant_idx].be_only) || sreq_r[i_grant_idx])
  );

  // home and buffer always ready
  if (PROGRESS) begin : g_home_ready
    bnt_fv_assume u_as_home_ready (.i_ok(!i_rst_n || home_ready));
  end

  for (genvar i = 0; i < NTRK; i++) begin : g_trk_env
    // act rises at allocation and falls at release of a posted, unlinked line
    bnt_fv_assume u_as_act_alloc (.i_ok(!i_rst_n || !alloc_r[i] || act[i]));
    bnt_fv_assume u_as_act_rise (.i_ok(!i_rst_n || act_r[i] || alloc_r[i] || !act[i]));
    bnt_fv_assume u_as_act_fall (.i_ok(!i_rst_n || !act_r[i] || act[i] || release_ok_r[i]));

    // fields set by this unit's events, the allocation and the segment write
    bnt_fv_assume u_as_committed (.i_ok(!i_rst_n || (i_trk[i].committed == committed_r[i])));
    bnt_fv_assume u_as_posted (.i_ok(!i_rst_n || (i_trk[i].posted == posted_r[i])));
    bnt_fv_assume u_as_unlinked (.i_ok(!i_rst_n || (i_trk[i].unlinked == unlinked_r[i])));
    bnt_fv_assume u_as_relaxed (.i_ok(!i_rst_n || (i_trk[i].relaxed == relaxed_r[i])));
    bnt_fv_assume u_as_done (.i_ok(!i_rst_n || (i_trk[i].data_done == done_r[i])));
    bnt_fv_assume u_as_full (.i_ok(!i_rst_n || (i_trk[i].full == full_r[i])));

    // o_cready of bnt_trk
    bnt_fv_assume u_as_cready (
        .i_ok(!i_rst_n || (i_cready[i] == (act[i] && (i_trk[i].own == OWN_HELD) &&
            !i_trk[i].upg && i_trk[i].data_done && !i_trk[i].committed &&
            (i_trk[i].full || (i_trk[i].need_d && i_trk[i].old_here) || i_trk[i].be_only))))
    );

    // a starved request stays pending until its grant, and is written whole or by mask
    bnt_fv_assume u_as_sreq_state (
        .i_ok(!i_rst_n || !sreq_r[i] || (act[i] && (i_trk[i].own == OWN_PEND) &&
            !i_trk[i].upg && i_trk[i].starved && (i_trk[i].full || i_trk[i].be_only)))
    );
  end

  // a strict line commits after every earlier line of its chain
  bnt_fv_assert u_f_order (
      .i_ok(!i_rst_n || !o_commit_valid || relaxed_r[o_commit_idx] ||
          ((older_r[o_commit_idx] & ~committed_r) == '0))
  );

  // one line a commit, never twice, and only with a reason
  bnt_fv_assert u_f_commit_once (
      .i_ok(!i_rst_n || !o_commit_valid || (act[o_commit_idx] && !committed_r[o_commit_idx]))
  );
  bnt_fv_assert u_f_commit_live (
      .i_ok(!i_rst_n || !o_commit_valid || live_cause || starve_cause || cut_cause)
  );

  // the starved commit told to bnt_snp is the starved head granted in the cycle before
  bnt_fv_assert u_f_starve_commit (
      .i_ok(!i_rst_n || (o_starve_commit == starve_commit) && (!o_starve_commit ||
          ((o_starve_idx == sgrant_idx_r) && act[o_starve_idx] && !committed_r[o_starve_idx])))
  );

  // posts follow commits once each, in commit order
  bnt_fv_assert u_f_post_once (
      .i_ok(!i_rst_n || !o_post_valid || (committed_r[o_post_idx] && !posted_r[o_post_idx]))
  );
  bnt_fv_assert u_f_post_order (
      .i_ok(!i_rst_n || !o_post_valid || ((before_r[o_post_idx] & ~posted_r) == '0))
  );

  // the token passes only over committed lines
  bnt_fv_assert u_f_unlink_committed (.i_ok(!i_rst_n || ((o_unlink & ~committed_r) == '0)));
  bnt_fv_assert u_f_head_linked (
      .i_ok(!i_rst_n || ((o_head & ~(act & ~unlinked_r & ~committed_r)) == '0))
  );
  for (genvar c = 0; c < NCHAIN; c++) begin : g_chain_check
    bnt_fv_assert u_f_head_one (.i_ok(!i_rst_n || ($countones(o_head & in_chain[c]) <= 1)));
  end

  // the queue and its reservations
  bnt_fv_assert u_f_cq_room (.i_ok(!i_rst_n || (room_used <= ROOM_W'(CQD))));
  bnt_fv_assert u_f_starve_room (.i_ok(!i_rst_n || !o_starve_ok || (room_used < ROOM_W'(CQD))));
  bnt_fv_assert u_f_starve_resv (.i_ok(!i_rst_n || !starve_commit || (resv_r != '0)));
  bnt_fv_assert u_f_resv_match (
      .i_ok(!i_rst_n || (resv_r == CNT_W'($countones(sreq_r)) + CNT_W'(sgrant_vld_r)))
  );

  // progress with the home ready
  if (PROGRESS) begin : g_progress
    for (genvar i = 0; i < NTRK; i++) begin : g_line
      bnt_fv_assert u_f_head_wait (.i_ok(!i_rst_n || (wait_r[i] < WAIT_W'(HEAD_WAIT))));
      bnt_fv_assert u_f_post_wait (.i_ok(!i_rst_n || (age_r[i] < AGE_W'(AGE_LIMIT_POST))));
    end
  end

`else

  // a strict line commits after every earlier line of its chain
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_valid && !relaxed_r[o_commit_idx] |-> (older_r[o_commit_idx] & ~committed_r) == '0);

  // one line a commit, never twice, and only with a reason
  a_commit_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_valid |-> act[o_commit_idx] && !committed_r[o_commit_idx]);
  a_commit_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_valid |-> live_cause || starve_cause || cut_cause);

  // the starved commit told to bnt_snp is the starved head granted in the cycle before
  a_starve_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_starve_commit == starve_commit && (!o_starve_commit ||
      (o_starve_idx == sgrant_idx_r && act[o_starve_idx] && !committed_r[o_starve_idx])));

  // posts follow commits once each, in commit order
  a_post_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_post_valid |-> committed_r[o_post_idx] && !posted_r[o_post_idx]);
  a_post_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_post_valid |-> (before_r[o_post_idx] & ~posted_r) == '0);

  // the token passes only over committed lines
  a_unlink_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_unlink & ~committed_r) == '0);
  a_head_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_head & ~(act & ~unlinked_r & ~committed_r)) == '0);
  for (genvar c = 0; c < NCHAIN; c++) begin : g_head
    a_head_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_head & in_chain[c]));
  end

  // the queue and its reservations
  a_cq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) room_used <= ROOM_W'(CQD));
  a_starve_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_starve_ok |-> room_used < ROOM_W'(CQD));
  a_starve_resv :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) starve_commit |-> resv_r != '0);

  // progress with the home ready
  if (PROGRESS) begin : g_progress
    for (genvar i = 0; i < NTRK; i++) begin : g_line
      // The stall is sampled because testbenches drive the buffer grant between clock edges,
      // and disable iff reads current values. The consequent is a ##1 step, not |=> on an
      // or, which one simulator does not check after a repeated antecedent.
      a_head_wait :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(home_ready))
          (head_ready[i] && !commit_hit[i]) [* HEAD_WAIT-1] |-> ##1 (!head_ready[i] || commit_hit[i]));
      a_post_wait :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(home_ready))
          commit_hit[i] |-> ##[1:AGE_LIMIT_POST] post_hit[i]);
    end
  end

`endif

endmodule
