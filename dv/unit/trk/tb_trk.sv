module tb_trk;
  import bnt_pkg::*;

  parameter int NTRK = NUM_TRK;
  localparam int TW = $clog2(NTRK);

  localparam int RUN_CYCLES = 24000;
  localparam int WATCHDOG = 3000;
  localparam int REL_LIMIT = 200;
  localparam int NLINE = 5;
  localparam logic [STRB_W-1:0] MASK_FULL = '1;

  `define TB_ERR(msg) begin errors++; $error("cycle %0d: %s", cycle, msg); end

  // clock and reset
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  logic                  alloc_valid;
  logic                  alloc_ready;
  seg_t                  alloc_seg;
  logic    [     TW-1:0] alloc_idx;
  trk_t                  trk            [NTRK];
  logic    [   NTRK-1:0] cready;
  logic                  scam_valid;
  logic    [LADDR_W-1:0] scam_laddr;
  logic    [   NTRK-1:0] scam_match;
  logic                  rlook_valid;
  logic                  rlook_ready;
  logic    [LADDR_W-1:0] rlook_laddr;
  logic                  rlook_done;
  logic                  rlook_hit;
  logic    [     TW-1:0] rlook_idx;
  logic                  wseg_done;
  logic    [     TW-1:0] wseg_idx;
  logic    [ SLOT_W-1:0] wseg_slot;
  logic    [ STRB_W-1:0] wseg_mask;
  logic                  wseg_poison;
  logic                  issue_valid;
  logic    [     TW-1:0] issue_idx;
  req_op_e               issue_op;
  logic                  issue_old_new;
  logic    [ SLOT_W-1:0] issue_old_slot;
  logic                  beonly_valid;
  logic    [     TW-1:0] beonly_idx;
  logic                  grant_valid;
  logic    [     TW-1:0] grant_idx;
  logic                  grant_data;
  logic                  grant_poison;
  logic                  loss_valid;
  logic    [     TW-1:0] loss_idx;
  logic                  rereq_valid;
  logic    [     TW-1:0] rereq_idx;
  logic                  commit_valid;
  logic    [     TW-1:0] commit_idx;
  logic                  post_valid;
  logic    [     TW-1:0] post_idx;
  logic    [   NTRK-1:0] unlink;
  logic                  rel_valid;
  logic    [     TW-1:0] rel_idx;
  logic    [ SLOT_W-1:0] rel_data_slot;
  logic                  rel_old_vld;
  logic    [ SLOT_W-1:0] rel_old_slot;
  logic                  starve_ev;

  bnt_trk #(
      .NTRK(NTRK)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_alloc_valid   (alloc_valid),
      .o_alloc_ready   (alloc_ready),
      .i_alloc_seg     (alloc_seg),
      .o_alloc_idx     (alloc_idx),
      .o_trk           (trk),
      .o_cready        (cready),
      .i_scam_valid    (scam_valid),
      .i_scam_laddr    (scam_laddr),
      .o_scam_match    (scam_match),
      .i_rlook_valid   (rlook_valid),
      .o_rlook_ready   (rlook_ready),
      .i_rlook_laddr   (rlook_laddr),
      .o_rlook_done    (rlook_done),
      .o_rlook_hit     (rlook_hit),
      .o_rlook_idx     (rlook_idx),
      .i_wseg_done     (wseg_done),
      .i_wseg_idx      (wseg_idx),
      .i_wseg_slot     (wseg_slot),
      .i_wseg_mask     (wseg_mask),
      .i_wseg_poison   (wseg_poison),
      .i_issue_valid   (issue_valid),
      .i_issue_idx     (issue_idx),
      .i_issue_op      (issue_op),
      .i_issue_old_new (issue_old_new),
      .i_issue_old_slot(issue_old_slot),
      .i_beonly_valid  (beonly_valid),
      .i_beonly_idx    (beonly_idx),
      .i_grant_valid   (grant_valid && !grant_data),
      .i_grant_idx     (grant_idx),
      .i_grantd_valid  (grant_valid && grant_data),
      .i_grantd_idx    (grant_idx),
      .i_grantd_poison (grant_poison),
      .i_loss_valid    (loss_valid),
      .i_loss_idx      (loss_idx),
      .i_rereq_valid   (rereq_valid),
      .i_rereq_idx     (rereq_idx),
      .i_commit_valid  (commit_valid),
      .i_commit_idx    (commit_idx),
      .i_post_valid    (post_valid),
      .i_post_idx      (post_idx),
      .i_unlink        (unlink),
      .o_rel_valid     (rel_valid),
      .o_rel_idx       (rel_idx),
      .o_rel_data_slot (rel_data_slot),
      .o_rel_old_vld   (rel_old_vld),
      .o_rel_old_slot  (rel_old_slot),
      .o_starve_ev     (starve_ev)
  );

  // random numbers
  int unsigned rng;
  int seed;
  int errors;
  int cycle;

  function automatic int unsigned rnd();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic bit chance(int pct);
    return (rnd() % 100) < pct;
  endfunction

  // random member of a vector, -1 when empty
  function automatic int pick(logic [NTRK-1:0] vec);
    int start;
    start = int'(rnd() % NTRK);
    for (int k = 0; k < NTRK; k++) begin
      if (vec[(start+k)%NTRK]) return (start + k) % NTRK;
    end
    return -1;
  endfunction

  // reference tracker table
  trk_t m[NTRK];
  int mpred[NTRK];
  int mseq[NTRK];
  bit mreqd[NTRK];
  int mpost_cyc[NTRK];
  int melig[NTRK];
  int seq_next;
  logic [LADDR_W-1:0] lines[NLINE];

  // link in flight: allocation one cycle back
  bit lk_vld;
  int lk_new;
  int lk_cand;
  int lk_cand_seq;
  int lk_cand_link;  // candidate was itself allocated one cycle earlier

  // expected registered outputs
  logic [NTRK-1:0] exp_scam;
  bit exp_starve;
  typedef struct {
    int due;
    bit hit;
    int idx;
  } look_t;
  look_t looks[$];

  // coverage of the review cases
  int cov_chain3;
  int cov_b2b;
  int cov_rel_look;
  int cov_rel_link;
  int cov_rel_soon;
  int cov_upg_loss;
  int cov_starve;
  int cov_cut;
  int cov_first_alloc;
  int resets;
  int allocs;
  int rlooks;
  int alloc_wait;
  int rlook_wait;
  bit after_reset;
  int burst_left;
  logic [LADDR_W-1:0] burst_line;

  function automatic bit m_cready(int i);
    return m[i].act && m[i].own == OWN_HELD && !m[i].upg && m[i].data_done && !m[i].committed &&
        (m[i].full || (m[i].need_d && m[i].old_here) || m[i].be_only);
  endfunction

  task automatic model_reset();
    for (int i = 0; i < NTRK; i++) begin
      m[i] = '0;
      mpred[i] = -1;
      mseq[i] = 0;
      mreqd[i] = 0;
      mpost_cyc[i] = 0;
      melig[i] = 0;
    end
    lk_vld = 0;
    exp_scam = '0;
    exp_starve = 0;
    looks.delete();
    alloc_wait = 0;
    rlook_wait = 0;
  endtask

  task automatic drive_idle();
    alloc_valid = 0;
    rlook_valid = 0;
    scam_valid = 0;
    wseg_done = 0;
    issue_valid = 0;
    beonly_valid = 0;
    grant_valid = 0;
    loss_valid = 0;
    rereq_valid = 0;
    commit_valid = 0;
    post_valid = 0;
    unlink = '0;
  endtask

  // events for the next edge, chosen from the reference table
  task automatic drive_events();
    logic [NTRK-1:0] v;
    int k;
    int g;
    int l;
    int c;

    scam_valid = chance(30);
    scam_laddr = lines[rnd()%NLINE];

    // allocation held until taken
    if (!(alloc_valid && !alloc_ready_seen)) begin
      alloc_valid = after_reset || burst_left > 0 || chance(((cycle / 400) % 2 == 0) ? 55 : 8);
      alloc_seg = seg_t'({rnd(), rnd(), rnd()});
      alloc_seg.laddr = lines[rnd()%NLINE];
      if (burst_left > 0) begin
        alloc_seg.laddr = burst_line;
        burst_left--;
      end else if (chance(3)) begin
        burst_line = lines[rnd()%NLINE];
        burst_left = 2;
        alloc_seg.laddr = burst_line;
      end else if (chance(80)) begin
        // line of a tail that may release during the lookup
        for (int i = 0; i < NTRK; i++) begin
          v[i] = m[i].act && m[i].tail && m[i].posted && m[i].unlinked;
        end
        k = pick(v);
        if (k >= 0) alloc_seg.laddr = m[k].laddr;
      end
    end
    after_reset = 0;

    if (!(rlook_valid && !rlook_ready_seen)) begin
      rlook_valid = chance(25);
      rlook_laddr = lines[rnd()%NLINE];
    end

    // segment data
    for (int i = 0; i < NTRK; i++) v[i] = m[i].act && !m[i].data_done;
    k = chance(40) ? pick(v) : -1;
    wseg_done = k >= 0;
    wseg_idx = TW'(k);
    wseg_slot = SLOT_W'(rnd());
    wseg_mask = chance(60) ? MASK_FULL : {16{rnd()}};
    wseg_poison = chance(10);

    // request issue, first or upgrade
    for (int i = 0; i < NTRK; i++) begin
      v[i] = m[i].act && !m[i].wait_pred && !m[i].rereq_wait &&
          (m[i].own == OWN_IDLE || (m[i].own == OWN_HELD && !m[i].upg && !m[i].committed &&
           m[i].covered && m[i].data_done && !m[i].full && !m[i].starved && !m[i].be_only &&
           !m[i].old_here));
    end
    k = chance(50) ? pick(v) : -1;
    issue_valid = k >= 0;
    issue_idx = TW'(k);
    issue_op = REQ_OWN;
    issue_old_new = 0;
    issue_old_slot = SLOT_W'(rnd());
    if (k >= 0) begin
      if (m[k].own == OWN_HELD || (m[k].need_d && !m[k].starved)) issue_op = REQ_OWN_D;
      issue_old_new = issue_op == REQ_OWN_D && !m[k].old_vld && chance(80);
    end

    // byte-enable fallback
    for (int i = 0; i < NTRK; i++) v[i] = m[i].act && !m[i].committed && !m[i].be_only;
    k = chance(5) ? pick(v) : -1;
    beonly_valid = k >= 0;
    beonly_idx = TW'(k);

    // grant
    for (int i = 0; i < NTRK; i++) v[i] = m[i].act && (m[i].own == OWN_PEND || m[i].upg);
    g = chance(40) ? pick(v) : -1;
    grant_valid = g >= 0;
    grant_idx = TW'(g);
    grant_data = g >= 0 && mreqd[g];
    grant_poison = chance(10);

    // loss
    for (int i = 0; i < NTRK; i++) begin
      v[i] = m[i].act && m[i].own == OWN_HELD && !m[i].committed && i != g;
    end
    l = chance(12) ? pick(v) : -1;
    loss_valid = l >= 0;
    loss_idx = TW'(l);

    // snoop response accepted
    for (int i = 0; i < NTRK; i++) v[i] = m[i].act && m[i].rereq_wait && i != l;
    k = chance(40) ? pick(v) : -1;
    rereq_valid = k >= 0;
    rereq_idx = TW'(k);

    // commit: ready, starved grant or cut-through
    c = -1;
    if (g >= 0 && !grant_data && m[g].starved && m[g].data_done && m[g].own == OWN_PEND && chance(80)) begin
      c = g;
      cov_starve++;
    end else if (wseg_done && wseg_mask == MASK_FULL && m[wseg_idx].own == OWN_HELD &&
                 !m[wseg_idx].upg && int'(wseg_idx) != l && chance(
            50
        )) begin
      c = int'(wseg_idx);
      cov_cut++;
    end else begin
      for (int i = 0; i < NTRK; i++) v[i] = m_cready(i) && i != l;
      if (chance(60)) c = pick(v);
    end
    commit_valid = c >= 0;
    commit_idx   = TW'(c);

    // post and unlink
    for (int i = 0; i < NTRK; i++) v[i] = m[i].act && m[i].committed && !m[i].posted;
    k = chance(70) ? pick(v) : -1;
    post_valid = k >= 0;
    post_idx = TW'(k);
    unlink = '0;
    for (int i = 0; i < NTRK; i++) v[i] = m[i].act && !m[i].unlinked && m[i].committed;
    for (int n = 0; n < 2; n++) begin
      k = chance(40) ? pick(v) : -1;
      if (k >= 0) unlink[k] = 1'b1;
    end
    for (int i = 0; i < NTRK; i++) v[i] = m[i].act && !m[i].unlinked && chance(2);
    unlink = unlink | v;
  endtask

  bit alloc_ready_seen;
  bit rlook_ready_seen;

  // checks and reference update at the edge
  always @(posedge clk) begin
    trk_t nx[NTRK];
    int npred[NTRK];
    int cand;
    bit alloc_go;
    bit rlook_go;
    int free_cnt;
    logic [NTRK-1:0] scam_now;

    cycle++;
    alloc_ready_seen = alloc_ready;
    rlook_ready_seen = rlook_ready;
    if (!rst_n) begin
      model_reset();
    end else begin
      alloc_go = alloc_valid && alloc_ready;
      rlook_go = rlook_valid && rlook_ready;

      // live state
      for (int i = 0; i < NTRK; i++) begin
        if (trk[i].act !== m[i].act) begin
          `TB_ERR($sformatf("trk %0d act %0b, expected %0b", i, trk[i].act, m[i].act))
        end else if (m[i].act && trk[i] !== m[i]) begin
          `TB_ERR($sformatf("trk %0d state %h, expected %h", i, trk[i], m[i]))
        end
        if (m[i].act && m[i].wait_pred && mpred[i] >= 0 && dut.pred_r[i] !== TW'(mpred[i]))
          `TB_ERR($sformatf("trk %0d waits on %0d, expected %0d", i, dut.pred_r[i], mpred[i]))
        if (cready[i] !== m_cready(i)) `TB_ERR($sformatf("trk %0d cready %0b", i, cready[i]))
      end
      if (scam_match !== exp_scam)
        `TB_ERR($sformatf("scam match %h, expected %h", scam_match, exp_scam))
      if (starve_ev !== exp_starve) `TB_ERR("starve event")

      // port turns and the free pool
      free_cnt = 0;
      for (int i = 0; i < NTRK; i++) if (!m[i].act) free_cnt++;
      if (free_cnt >= 2 && !alloc_ready && !rlook_valid)
        `TB_ERR("allocation bubble with free trackers")
      if (alloc_go && m[alloc_idx].act) `TB_ERR("allocation of an active tracker")
      alloc_wait = (alloc_valid && !alloc_ready) ? alloc_wait + 1 : 0;
      rlook_wait = (rlook_valid && !rlook_ready) ? rlook_wait + 1 : 0;
      if (rlook_wait > 3) `TB_ERR("read lookup waited more than three cycles")
      if (alloc_wait > WATCHDOG) begin
        for (int i = 0; i < NTRK; i++)
        if (m[i].act && !m[i].wait_pred)
          $display(
              "trk %0d own %0d upg %0b dd %0b full %0b cov %0b nd %0b oh %0b be %0b st %0b rw %0b cm %0b po %0b ul %0b",
              i,
              m[i].own,
              m[i].upg,
              m[i].data_done,
              m[i].full,
              m[i].covered,
              m[i].need_d,
              m[i].old_here,
              m[i].be_only,
              m[i].starved,
              m[i].rereq_wait,
              m[i].committed,
              m[i].posted,
              m[i].unlinked
          );
        $fatal(1, "cycle %0d: allocation hung", cycle);
      end

      // read lookups in order, two cycles later
      if (rlook_done) begin
        if (looks.size() == 0) begin
          `TB_ERR("unexpected lookup result")
        end else begin
          if (looks[0].due != cycle || rlook_hit !== looks[0].hit ||
              (looks[0].hit && rlook_idx !== TW'(looks[0].idx)))
            `TB_ERR($sformatf(
                    "lookup hit %0b idx %0d, expected %0b %0d due %0d",
                    rlook_hit,
                    rlook_idx,
                    looks[0].hit,
                    looks[0].idx,
                    looks[0].due
                    ))
          void'(looks.pop_front());
        end
      end
      if (looks.size() != 0 && looks[0].due < cycle) begin
        `TB_ERR("lookup result missing")
        void'(looks.pop_front());
      end

      // release legality and liveness
      // Release needs posted and unlinked alone, since a read pins a slot and not a tracker.
      // It comes two cycles after the post at the earliest.
      if (rel_valid) begin
        if (!(m[rel_idx].act && m[rel_idx].posted && m[rel_idx].unlinked))
          `TB_ERR($sformatf("release of trk %0d not ready", rel_idx))
        if (mpost_cyc[rel_idx] >= cycle - 1) `TB_ERR("release without posted visible")
        if (mpost_cyc[rel_idx] == cycle - 2) cov_rel_soon++;
        if (rel_data_slot !== m[rel_idx].data_slot || rel_old_vld !== m[rel_idx].old_vld ||
            (m[rel_idx].old_vld && rel_old_slot !== m[rel_idx].old_slot))
          `TB_ERR("release slots")
      end
      for (int i = 0; i < NTRK; i++) begin
        melig[i] = (m[i].act && m[i].posted && m[i].unlinked) ? melig[i] + 1 : 0;
        if (melig[i] > REL_LIMIT) $fatal(1, "cycle %0d: trk %0d never released", cycle, i);
      end

      // next reference state
      for (int i = 0; i < NTRK; i++) begin
        nx[i] = m[i];
        npred[i] = mpred[i];
      end

      // link of the allocation one cycle back
      if (lk_vld) begin
        bit link;
        link = lk_cand >= 0 && m[lk_cand].act && mseq[lk_cand] == lk_cand_seq &&
            !(rel_valid && int'(rel_idx) == lk_cand);
        if (lk_cand >= 0 && !link) begin
          if (m[lk_cand].act && mseq[lk_cand] == lk_cand_seq) cov_rel_link++;
          else cov_rel_look++;
        end
        if (link && lk_cand_link == 2) cov_chain3++;
        if (link && lk_cand_link >= 1) cov_b2b++;
        nx[lk_new].wait_pred = link;
        npred[lk_new] = link ? lk_cand : -1;
        if (link) nx[lk_cand].tail = 0;
      end

      // successor wakes on release
      if (rel_valid) begin
        for (int i = 0; i < NTRK; i++) begin
          if (m[i].act && m[i].wait_pred && mpred[i] == int'(rel_idx) &&
              !(lk_vld && lk_new == i)) begin
            nx[i].wait_pred = 0;
            npred[i] = -1;
          end
        end
      end

      // request side
      if (issue_valid) begin
        if (m[issue_idx].own == OWN_HELD) begin
          nx[issue_idx].upg = 1;
        end else begin
          nx[issue_idx].own = OWN_PEND;
        end
        mreqd[issue_idx] = issue_op == REQ_OWN_D;
        if (issue_old_new) begin
          nx[issue_idx].old_vld  = 1;
          nx[issue_idx].old_slot = issue_old_slot;
        end
      end
      if (beonly_valid) nx[beonly_idx].be_only = 1;
      if (grant_valid) begin
        nx[grant_idx].own = OWN_HELD;
        nx[grant_idx].upg = 0;
        if (grant_data) begin
          nx[grant_idx].old_here = 1;
          nx[grant_idx].opoison  = grant_poison;
        end
      end
      exp_starve = 0;
      if (loss_valid) begin
        bit upg_now;
        upg_now = m[loss_idx].upg || (issue_valid && issue_idx == loss_idx);
        if (issue_valid && issue_idx == loss_idx) cov_upg_loss++;
        nx[loss_idx].own = upg_now ? OWN_PEND : OWN_IDLE;
        nx[loss_idx].upg = 0;
        nx[loss_idx].old_here = 0;
        nx[loss_idx].rereq_wait = 1;
        if (m[loss_idx].losses < 2) nx[loss_idx].losses = m[loss_idx].losses + 1;
        if (nx[loss_idx].losses == 2 && !m[loss_idx].starved) begin
          nx[loss_idx].starved = 1;
          exp_starve = 1;
        end
      end
      if (rereq_valid) nx[rereq_idx].rereq_wait = 0;
      if (wseg_done) begin
        nx[wseg_idx].data_done = 1;
        nx[wseg_idx].data_slot = wseg_slot;
        nx[wseg_idx].full = wseg_mask == MASK_FULL;
        nx[wseg_idx].wpoison = wseg_poison;
        // holes after a loss give byte enables, never an upgrade
        if (m[wseg_idx].covered && wseg_mask != MASK_FULL) begin
          if (nx[wseg_idx].losses == 0) nx[wseg_idx].need_d = 1;
          else nx[wseg_idx].be_only = 1;
        end
      end
      if (commit_valid) nx[commit_idx].committed = 1;
      if (post_valid) begin
        nx[post_idx].posted = 1;
        mpost_cyc[post_idx] = cycle;
      end
      for (int i = 0; i < NTRK; i++) if (unlink[i]) nx[i].unlinked = 1;

      // release
      if (rel_valid) begin
        nx[rel_idx].act = 0;
        nx[rel_idx].tail = 0;
        nx[rel_idx].wait_pred = 0;
        nx[rel_idx].own = OWN_IDLE;
        npred[rel_idx] = -1;
      end

      // snoop cam, table of this cycle
      for (int i = 0; i < NTRK; i++) scam_now[i] = m[i].act && m[i].laddr == scam_laddr;
      exp_scam = scam_valid ? scam_now : '0;

      // read lookup, table of this cycle
      if (rlook_go) begin
        look_t e;
        e.due = cycle + 2;
        e.hit = 0;
        e.idx = 0;
        for (int i = 0; i < NTRK; i++) begin
          if (m[i].act && !m[i].wait_pred && m[i].laddr == rlook_laddr) begin
            if (e.hit) `TB_ERR("two active trackers on one line")
            e.hit = 1;
            e.idx = i;
          end
        end
        looks.push_back(e);
        rlooks++;
      end

      // allocation: the youngest tracker of the line becomes the predecessor
      lk_vld = 0;
      if (alloc_go) begin
        int best;
        best = -1;
        for (int i = 0; i < NTRK; i++) begin
          if (m[i].act && m[i].laddr == alloc_seg.laddr && (best < 0 || mseq[i] > mseq[best]))
            best = i;
        end
        lk_vld = 1;
        lk_new = int'(alloc_idx);
        lk_cand = best;
        lk_cand_seq = best >= 0 ? mseq[best] : 0;
        lk_cand_link = 0;
        if (best >= 0 && mseq[best] == seq_next - 1) begin
          lk_cand_link = 1;
          if (npred[best] >= 0 && mseq[npred[best]] == seq_next - 2) lk_cand_link = 2;
        end
        nx[alloc_idx] = '0;
        nx[alloc_idx].act = 1;
        nx[alloc_idx].laddr = alloc_seg.laddr;
        nx[alloc_idx].chain = alloc_seg.chain;
        nx[alloc_idx].burst = alloc_seg.burst;
        nx[alloc_idx].relaxed = alloc_seg.relaxed;
        nx[alloc_idx].stash = alloc_seg.stash;
        nx[alloc_idx].core = alloc_seg.core;
        nx[alloc_idx].covered = alloc_seg.covered;
        nx[alloc_idx].last = alloc_seg.last;
        nx[alloc_idx].need_d = !alloc_seg.covered;
        nx[alloc_idx].tail = 1;
        nx[alloc_idx].wait_pred = 1;
        npred[alloc_idx] = -1;
        mseq[alloc_idx] = seq_next;
        mpost_cyc[alloc_idx] = 0;
        seq_next++;
        allocs++;
      end else begin
        seq_next += 2;
      end

      for (int i = 0; i < NTRK; i++) begin
        m[i] = nx[i];
        mpred[i] = npred[i];
      end
    end
  end

  // stimulus on the falling edge
  initial begin
    int reset_at[2];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 32'h9e37_79b9 ^ (unsigned'(seed) * 32'h85eb_ca6b);
    if (rng == 0) rng = 1;
    for (int i = 0; i < NLINE; i++) lines[i] = {rnd(), rnd()};
    errors = 0;
    cycle = 0;
    seq_next = 1;
    burst_left = 0;
    after_reset = 0;
    alloc_ready_seen = 0;
    rlook_ready_seen = 0;
    model_reset();
    drive_idle();
    alloc_seg = '0;
    rlook_laddr = '0;
    rst_n = 0;
    reset_at[0] = RUN_CYCLES / 3 + int'(rnd() % 100);
    reset_at[1] = 2 * RUN_CYCLES / 3 + int'(rnd() % 100);
    repeat (4) @(negedge clk);
    rst_n = 1;
    after_reset = 1;
    resets = 0;

    for (int n = 0; n < RUN_CYCLES; n++) begin
      if (n == reset_at[0] || n == reset_at[1]) begin
        // reset in mid-traffic, one cycle or a few
        rst_n = 0;
        drive_idle();
        repeat ((resets == 0) ? 1 : 3) @(negedge clk);
        rst_n = 1;
        after_reset = 1;
        resets++;
        alloc_ready_seen = 0;
        rlook_ready_seen = 0;
      end
      if (after_reset) cov_first_alloc++;
      drive_events();
      @(negedge clk);
    end
    while (alloc_valid && !alloc_ready_seen) begin
      drive_events();
      @(negedge clk);
    end
    drive_idle();
    repeat (4) @(negedge clk);

    if ($test$plusargs("verbose")) begin
      $display("allocs %0d lookups %0d chain3 %0d b2b %0d rel_look %0d rel_link %0d rel_soon %0d",
               allocs, rlooks, cov_chain3, cov_b2b, cov_rel_look, cov_rel_link, cov_rel_soon);
      $display("upg_loss %0d starve %0d cut %0d", cov_upg_loss, cov_starve, cov_cut);
    end
    if (cov_first_alloc != resets + 1) `TB_ERR("first cycle after reset not driven")
    if (cov_chain3 == 0) `TB_ERR("three segments of one line not seen")
    if (cov_b2b == 0) `TB_ERR("back-to-back allocation on one line not seen")
    if (cov_rel_look == 0) `TB_ERR("predecessor released during the lookup not seen")
    if (cov_rel_link == 0) `TB_ERR("predecessor released in the link cycle not seen")
    if (cov_rel_soon == 0) `TB_ERR("release two cycles after the post not seen")
    if (cov_starve == 0) `TB_ERR("starved grant commit not seen")
    if (cov_cut == 0) `TB_ERR("cut-through commit not seen")
    if (rlooks == 0) `TB_ERR("no read lookups")
    if (errors != 0) $fatal(1, "TEST FAILED seed=%0d errors=%0d", seed, errors);
    $display("TEST PASSED seed=%0d", seed);
    $finish;
  end

  // cycle watchdog
  initial begin
    #(10 * (RUN_CYCLES + 5000));
    $fatal(1, "watchdog: run did not finish");
  end

endmodule
