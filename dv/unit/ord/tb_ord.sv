module tb_ord;
  import bnt_pkg::*;

  parameter int NTRK = NUM_TRK;
  parameter int NCHAIN = NUM_CHAIN;
  localparam int TW = $clog2(NTRK);
  localparam int CW = $clog2(NCHAIN);
  localparam int CQD = CQ_DEPTH;

  localparam int RANDOM_CYCLES = 12000;
  localparam int DRAIN_LIMIT = 20000;
  localparam int CUT_LATENCY = 3;
  localparam logic [STRB_W-1:0] ALL_LANES = '1;

  // line kinds
  localparam int KIND_FULL = 0;
  localparam int KIND_MERGE = 1;
  localparam int KIND_BEONLY = 2;

  // phases
  localparam int PH_RANDOM = 0;
  localparam int PH_DRAIN = 1;
  localparam int PH_RATE = 2;
  localparam int PH_STEAL = 3;

  // clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  trk_t                  trk           [NTRK];
  logic   [    NTRK-1:0] cready;
  logic                  alloc_done;
  logic   [      TW-1:0] alloc_idx;
  logic   [      CW-1:0] alloc_chain;
  logic                  alloc_relaxed;
  logic   [    NTRK-1:0] snp_blk;
  logic                  grant_valid;
  logic   [      TW-1:0] grant_idx;
  logic                  starve_take;
  logic                  starve_ok;
  logic                  wseg_done;
  logic   [      TW-1:0] wseg_idx;
  logic   [  STRB_W-1:0] wseg_mask;
  logic                  wseg_poison;
  logic   [  DATA_W-1:0] wseg_data;
  logic   [    NTRK-1:0] head;
  logic   [    NTRK-1:0] unlink;
  logic                  commit_valid;
  logic   [      TW-1:0] commit_idx;
  logic   [ BURST_W-1:0] commit_burst;
  logic                  post_valid;
  logic   [      TW-1:0] post_idx;
  logic   [ BURST_W-1:0] post_burst;
  logic                  cbuf_req;
  logic   [  SLOT_W-1:0] cbuf_slot;
  logic                  cbuf_gnt;
  logic   [  DATA_W-1:0] buf_rdata;
  logic   [  STRB_W-1:0] buf_rmask;
  logic                  wd_valid;
  logic                  wd_ready;
  wd_op_e                wd_op;
  logic   [HP_TAG_W-1:0] wd_tag;
  logic   [ LADDR_W-1:0] wd_addr;
  logic   [  STRB_W-1:0] wd_be;
  logic   [  CORE_W-1:0] wd_core;
  logic                  wd_poison;
  logic   [  DATA_W-1:0] wd_data;
  logic                  stash_ev;
  logic                  poison_ev;

  bnt_ord #(
      .NTRK  (NTRK),
      .NCHAIN(NCHAIN)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_trk          (trk),
      .i_cready       (cready),
      .i_alloc_done   (alloc_done),
      .i_alloc_idx    (alloc_idx),
      .i_alloc_chain  (alloc_chain),
      .i_alloc_relaxed(alloc_relaxed),
      .i_snp_blk      (snp_blk),
      .i_grant_valid  (grant_valid),
      .i_grant_idx    (grant_idx),
      .i_starve_take  (starve_take),
      .o_starve_ok    (starve_ok),
      .i_wseg_done    (wseg_done),
      .i_wseg_idx     (wseg_idx),
      .i_wseg_mask    (wseg_mask),
      .i_wseg_poison  (wseg_poison),
      .i_wseg_data    (wseg_data),
      .o_head         (head),
      .o_unlink       (unlink),
      .o_commit_valid (commit_valid),
      .o_commit_idx   (commit_idx),
      .o_commit_burst (commit_burst),
      .o_post_valid   (post_valid),
      .o_post_idx     (post_idx),
      .o_post_burst   (post_burst),
      .o_cbuf_req     (cbuf_req),
      .o_cbuf_slot    (cbuf_slot),
      .i_cbuf_gnt     (cbuf_gnt),
      .i_buf_rdata    (buf_rdata),
      .i_buf_rmask    (buf_rmask),
      .o_hp_wd_valid  (wd_valid),
      .i_hp_wd_ready  (wd_ready),
      .o_hp_wd_op     (wd_op),
      .o_hp_wd_tag    (wd_tag),
      .o_hp_wd_addr   (wd_addr),
      .o_hp_wd_be     (wd_be),
      .o_hp_wd_core   (wd_core),
      .o_hp_wd_poison (wd_poison),
      .o_hp_wd_data   (wd_data),
      .o_stash_ev     (stash_ev),
      .o_poison_ev    (poison_ev)
  );

  // testbench model of the trackers
  int                  kind            [  NTRK];
  longint              seq             [  NTRK];
  logic   [STRB_W-1:0] mask_m          [  NTRK];
  logic   [DATA_W-1:0] data_m          [  NTRK];
  logic   [DATA_W-1:0] old_m           [  NTRK];
  logic                merged_m        [  NTRK];
  logic                sreq            [  NTRK];
  int                  cut_due         [  NTRK];
  logic                chain_sreq      [NCHAIN];
  longint              next_seq;
  int                  resv;
  int                  unposted;
  int                  post_q          [     $];
  // buffer reads the commit queue owes, in commit order: tracker, and old data or not
  int                  read_q          [     $];
  logic                read_old_q      [     $];
  int                  rd_trk;
  logic                rd_old;

  // run state
  int                  seed;
  int                  errors;
  int                  cycle;
  int                  phase;
  int                  wd_ready_pct;
  int                  gnt_pct;
  int                  loss_pct;
  int                  blk_pct;
  int                  alloc_pct;
  int                  reset_at;
  logic                force_alloc;
  int                  force_grant;
  logic                late_data;
  logic                rd_vld;
  logic   [SLOT_W-1:0] rd_slot;

  // events of this cycle, applied at the edge
  logic                ev_alloc;
  logic                ev_wseg;
  logic                ev_grant;
  logic                ev_take;
  logic                ev_loss;
  logic   [    TW-1:0] ev_loss_idx;
  logic   [  NTRK-1:0] ev_req;
  logic                ev_rel;
  logic   [    TW-1:0] ev_rel_idx;
  logic                ev_commit;
  logic   [    TW-1:0] ev_commit_idx;
  logic                ev_starve;
  logic                ev_post;
  logic   [    TW-1:0] ev_post_idx;
  logic   [  NTRK-1:0] ev_unlink;
  logic                ev_rd;
  logic   [SLOT_W-1:0] ev_rd_slot;
  int                  take_pick;
  int                  cut_expect;
  logic                starve_expect;
  int                  starve_pend;

  // stats
  int                  n_commit;
  int                  n_post;
  int                  n_cut;
  int                  n_starve;
  int                  n_relaxed_early;
  int                  n_stash;
  int                  n_merged;
  int                  n_starved_masked;
  int                  n_last_taken;
  int                  n_starve_blocked;
  int                  n_steal_wait;

  function automatic logic ready_of(int i);
    return trk[i].act && trk[i].own == OWN_HELD && !trk[i].upg && trk[i].data_done &&
        !trk[i].committed &&
        (trk[i].full || (trk[i].need_d && trk[i].old_here) || trk[i].be_only);
  endfunction

  function automatic logic [DATA_W-1:0] rand_data();
    logic [DATA_W-1:0] d;
    for (int w = 0; w < DATA_W / 32; w++) begin
      d[w*32+:32] = $urandom;
    end
    return d;
  endfunction

  function automatic logic [STRB_W-1:0] rand_partial();
    logic [STRB_W-1:0] m;
    m = {$urandom, $urandom};
    if (m == ALL_LANES) m[0] = 1'b0;
    if ($urandom_range(0, 9) == 0) m = '0;
    return m;
  endfunction

  function automatic int chain_of(int i);
    return int'(trk[i].chain[CW-1:0]);
  endfunction

  // every earlier line of the chain satisfies the test
  function automatic logic earlier_committed(int x);
    for (int y = 0; y < NTRK; y++) begin
      if (trk[y].act && y != x && chain_of(
              y
          ) == chain_of(
              x
          ) && seq[y] < seq[x] && !trk[y].committed) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic earlier_unlinked(int x);
    for (int y = 0; y < NTRK; y++) begin
      if (trk[y].act && y != x && chain_of(
              y
          ) == chain_of(
              x
          ) && seq[y] < seq[x] && !trk[y].unlinked) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int count_act();
    int n = 0;
    for (int i = 0; i < NTRK; i++) if (trk[i].act) n++;
    return n;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  task automatic clear_model();
    for (int i = 0; i < NTRK; i++) begin
      trk[i] = '0;
      sreq[i] = 1'b0;
      cut_due[i] = -1;
    end
    for (int c = 0; c < NCHAIN; c++) chain_sreq[c] = 1'b0;
    starve_pend = -1;
    resv = 0;
    unposted = 0;
    post_q.delete();
    read_q.delete();
    read_old_q.delete();
    rd_vld = 1'b0;
  endtask

  // tracker state updates at the edge
  task automatic apply_events();
    if (ev_alloc) begin
      int i = int'(alloc_idx);
      trk[i] = '0;
      trk[i].act = 1'b1;
      trk[i].chain = CHAIN_W'(alloc_chain);
      trk[i].relaxed = alloc_relaxed;
      trk[i].laddr = LADDR_W'({$urandom, $urandom});
      trk[i].burst = BURST_W'($urandom);
      trk[i].stash = ($urandom_range(0, 1) == 1);
      trk[i].core = CORE_W'($urandom);
      trk[i].covered = (kind[i] != KIND_MERGE);
      trk[i].need_d = (kind[i] == KIND_MERGE);
      trk[i].own = OWN_IDLE;
      seq[i] = next_seq;
      next_seq++;
      sreq[i] = 1'b0;
      cut_due[i] = -1;
    end
    if (ev_wseg) begin
      int i = int'(wseg_idx);
      trk[i].data_done = 1'b1;
      trk[i].data_slot = SLOT_W'(i);
      trk[i].old_slot = SLOT_W'($urandom);
      trk[i].full = (wseg_mask == ALL_LANES);
      trk[i].wpoison = wseg_poison;
      mask_m[i] = wseg_mask;
      data_m[i] = wseg_data;
    end
    for (int i = 0; i < NTRK; i++) begin
      if (ev_req[i]) trk[i].own = OWN_PEND;
    end
    if (ev_take) begin
      trk[take_pick].own = OWN_PEND;
      sreq[take_pick] = 1'b1;
      chain_sreq[chain_of(take_pick)] = 1'b1;
      if (!trk[take_pick].full) trk[take_pick].be_only = 1'b1;
      resv++;
    end
    starve_pend = (ev_grant && starve_expect) ? int'(grant_idx) : -1;
    if (ev_grant) begin
      int i = int'(grant_idx);
      trk[i].own = OWN_HELD;
      if (sreq[i]) begin
        sreq[i] = 1'b0;
        chain_sreq[chain_of(i)] = 1'b0;
      end else if (kind[i] == KIND_MERGE) begin
        trk[i].old_here = 1'b1;
        trk[i].opoison  = ($urandom_range(0, 15) == 0);
        old_m[i] = rand_data();
      end
    end
    if (ev_loss) begin
      int i = int'(ev_loss_idx);
      // a line that needs old data may lose during an upgrade, whose OWN_D stays outstanding
      trk[i].own = (kind[i] == KIND_MERGE && trk[i].data_done && $urandom_range(0, 1) == 0) ?
          OWN_PEND : OWN_IDLE;
      trk[i].old_here = 1'b0;
      if (trk[i].losses != 2'd2) trk[i].losses = trk[i].losses + 1'b1;
      if (trk[i].losses == 2'd2) trk[i].starved = 1'b1;
    end
    if (ev_commit) begin
      int i = int'(ev_commit_idx);
      trk[i].committed = 1'b1;
      unposted++;
      post_q.push_back(i);
      if (ev_starve) resv--;
      // a starved line is never merged
      merged_m[i] = trk[i].need_d && trk[i].old_here && !trk[i].full && !trk[i].be_only &&
          !trk[i].starved;
      if (cut_expect != i) begin
        read_q.push_back(i);
        read_old_q.push_back(1'b0);
        if (merged_m[i]) begin
          read_q.push_back(i);
          read_old_q.push_back(1'b1);
        end
      end
    end
    if (ev_post) begin
      trk[ev_post_idx].posted = 1'b1;
      unposted--;
    end
    for (int i = 0; i < NTRK; i++) begin
      if (ev_unlink[i]) trk[i].unlinked = 1'b1;
    end
    if (ev_rel) trk[ev_rel_idx] = '0;
  endtask

  task automatic clear_events();
    ev_alloc = 1'b0;
    ev_wseg = 1'b0;
    ev_grant = 1'b0;
    ev_take = 1'b0;
    ev_loss = 1'b0;
    ev_req = '0;
    ev_rel = 1'b0;
    ev_commit = 1'b0;
    ev_starve = 1'b0;
    ev_post = 1'b0;
    ev_unlink = '0;
    ev_rd = 1'b0;
    starve_expect = 1'b0;
    cut_expect = -1;
  endtask

  // inputs of this cycle, from the model
  task automatic drive_early();
    int n;
    alloc_done = 1'b0;
    alloc_idx = '0;
    alloc_chain = '0;
    alloc_relaxed = 1'b0;
    grant_valid = 1'b0;
    grant_idx = '0;
    starve_take = 1'b0;
    wseg_done = 1'b0;
    wseg_idx = '0;
    wseg_mask = '0;
    wseg_poison = 1'b0;
    wseg_data = rand_data();
    snp_blk = '0;
    cbuf_gnt = 1'b0;

    for (int i = 0; i < NTRK; i++) cready[i] = ready_of(i);

    // buffer data one cycle after the grant, an old-data slot's mask is left random
    if (rd_vld && rd_trk >= 0 && rd_old) begin
      buf_rdata = old_m[rd_trk];
      buf_rmask = {$urandom, $urandom};
    end else if (rd_vld && rd_trk >= 0) begin
      buf_rdata = data_m[rd_trk];
      buf_rmask = mask_m[rd_trk];
    end else begin
      buf_rdata = rand_data();
      buf_rmask = {$urandom, $urandom};
    end

    wd_ready = ($urandom_range(0, 99) < wd_ready_pct);
    if (!rst_n || phase == PH_RATE) return;

    // allocation
    if (force_alloc || ($urandom_range(0, 99) < alloc_pct)) begin
      n = $urandom_range(0, NTRK - 1);
      for (int k = 0; k < NTRK; k++) begin
        int i = (n + k) % NTRK;
        if (!trk[i].act && !ev_alloc) begin
          ev_alloc = 1'b1;
          alloc_done = 1'b1;
          alloc_idx = TW'(i);
          alloc_chain = CW'($urandom_range(0, NCHAIN - 1));
          alloc_relaxed = ($urandom_range(0, 3) == 0);
          n = $urandom_range(0, 9);
          kind[i] = (n < 6) ? KIND_FULL : (n < 8) ? KIND_MERGE : KIND_BEONLY;
        end
      end
    end

    // segment write
    if ($urandom_range(0, 2) != 0) begin
      n = $urandom_range(0, NTRK - 1);
      for (int k = 0; k < NTRK; k++) begin
        int i = (n + k) % NTRK;
        if (trk[i].act && !trk[i].data_done && !ev_wseg &&
            (!late_data || trk[i].own == OWN_HELD || $urandom_range(
                0, 19
            ) == 0)) begin
          ev_wseg = 1'b1;
          wseg_done = 1'b1;
          wseg_idx = TW'(i);
          wseg_mask = (kind[i] == KIND_FULL) ? ALL_LANES : rand_partial();
          wseg_poison = ($urandom_range(0, 19) == 0);
        end
      end
    end

    // requests of idle lines, the byte-enable fallback
    for (int i = 0; i < NTRK; i++) begin
      if (trk[i].act && trk[i].own == OWN_IDLE && !trk[i].starved && !trk[i].committed &&
          phase != PH_STEAL && $urandom_range(
              0, 7
          ) == 0) begin
        ev_req[i] = 1'b1;
      end
      if (trk[i].act && kind[i] == KIND_BEONLY && trk[i].data_done && !trk[i].full &&
          !trk[i].be_only && $urandom_range(
              0, 3
          ) == 0) begin
        trk[i].be_only = 1'b1;
        cready[i] = ready_of(i);
      end
    end

    // grant of one pending line
    if (force_grant >= 0) begin
      ev_grant = 1'b1;
      grant_valid = 1'b1;
      grant_idx = TW'(force_grant);
      starve_expect = sreq[force_grant];
      force_grant = -1;
    end else if ($urandom_range(0, 99) < gnt_pct) begin
      n = $urandom_range(0, NTRK - 1);
      for (int k = 0; k < NTRK; k++) begin
        int i = (n + k) % NTRK;
        if (trk[i].act && trk[i].own == OWN_PEND && !ev_req[i] && !ev_grant) begin
          ev_grant = 1'b1;
          grant_valid = 1'b1;
          grant_idx = TW'(i);
          starve_expect = sreq[i];
        end
      end
    end

    // snoop loss of a held line, its commit blocked in this cycle
    if ($urandom_range(0, 99) < loss_pct) begin
      n = $urandom_range(0, NTRK - 1);
      for (int k = 0; k < NTRK; k++) begin
        int i = (n + k) % NTRK;
        if (trk[i].act && trk[i].own == OWN_HELD && !trk[i].committed && !ev_loss &&
            i != starve_pend) begin
          ev_loss = 1'b1;
          ev_loss_idx = TW'(i);
          snp_blk[i] = 1'b1;
        end
      end
    end

    // a snoop deciding in a starved commit's cycle, answered WB_PEND, does not stop it
    if (starve_pend >= 0 && $urandom_range(0, 3) == 0) begin
      snp_blk[starve_pend] = 1'b1;
      n_starve_blocked++;
    end

    // snoop blocks without a loss
    for (int i = 0; i < NTRK; i++) begin
      if ($urandom_range(0, 999) < blk_pct && !(starve_expect && grant_idx == TW'(i))) begin
        snp_blk[i] = 1'b1;
      end
    end

    // release of one posted, unlinked line
    n = $urandom_range(0, NTRK - 1);
    for (int k = 0; k < NTRK; k++) begin
      int i = (n + k) % NTRK;
      if (trk[i].act && trk[i].posted && trk[i].unlinked && !ev_rel && $urandom_range(
              0, 1
          ) == 0 && !(ev_alloc && alloc_idx == TW'(i))) begin
        ev_rel = 1'b1;
        ev_rel_idx = TW'(i);
      end
    end
  endtask

  // inputs that follow outputs from registers
  task automatic drive_late();
    if (!rst_n) return;
    cbuf_gnt  = cbuf_req && ($urandom_range(0, 99) < gnt_pct || phase == PH_RATE);

    // starved request of a head with its data written
    take_pick = -1;
    if (phase != PH_RATE && starve_ok) begin
      int n = $urandom_range(0, NTRK - 1);
      for (int k = 0; k < NTRK; k++) begin
        int i = (n + k) % NTRK;
        if (take_pick < 0 && trk[i].act && trk[i].starved && trk[i].own == OWN_IDLE &&
            trk[i].data_done && head[i] && !chain_sreq[chain_of(
                i
            )] && !ev_req[i] && !(ev_grant && grant_idx == TW'(i)) && $urandom_range(
                0, 1
            ) == 0) begin
          take_pick = i;
        end
      end
    end
    if (take_pick >= 0) begin
      ev_take = 1'b1;
      starve_take = 1'b1;
    end

    // cut-through conditions at the ports
    if (wseg_done && wseg_mask == ALL_LANES && trk[wseg_idx].own == OWN_HELD && !trk[wseg_idx].upg &&
        head[wseg_idx] && !snp_blk[wseg_idx] && unposted == 0 && starve_pend < 0 &&
        (resv + int'(starve_take)) < CQD) begin
      cut_expect = int'(wseg_idx);
    end
  endtask

  // outputs of this cycle against the model
  task automatic check_outputs();
    int ch;
    int i;
    logic [NCHAIN-1:0] seen;
    if (!rst_n) return;
    ev_commit = commit_valid;
    ev_commit_idx = commit_idx;
    ev_starve = commit_valid && starve_pend >= 0 && int'(commit_idx) == starve_pend;
    ev_post = post_valid;
    ev_post_idx = post_idx;
    ev_unlink = unlink;
    ev_rd = cbuf_req && cbuf_gnt;
    ev_rd_slot = cbuf_slot;
    rd_trk = -1;
    rd_old = 1'b0;

    // buffer reads in commit order, a merged line's data slot and then its old-data slot
    if (ev_rd) begin
      if (read_q.size() == 0) fail($sformatf("buffer read of slot %0d owed by no line", cbuf_slot));
      else begin
        rd_trk = read_q.pop_front();
        rd_old = read_old_q.pop_front();
        if (cbuf_slot != (rd_old ? trk[rd_trk].old_slot : trk[rd_trk].data_slot)) begin
          fail($sformatf("buffer read of slot %0d for line %0d, %s slot expected", cbuf_slot,
                         rd_trk, rd_old ? "old-data" : "data"));
        end
      end
    end

    // heads
    seen = '0;
    for (int x = 0; x < NTRK; x++) begin
      if (head[x]) begin
        if (!trk[x].act || trk[x].committed) fail($sformatf("head %0d not an open line", x));
        else begin
          ch = chain_of(x);
          if (seen[ch]) fail($sformatf("two heads in chain %0d", ch));
          seen[ch] = 1'b1;
          if (!earlier_committed(x)) fail($sformatf("head %0d has an uncommitted elder", x));
        end
      end
    end

    // reservations
    if (starve_ok != ((unposted + resv) < CQD)) begin
      fail($sformatf("starve_ok %0b with %0d queued, %0d reserved", starve_ok, unposted, resv));
    end

    // a reservation of the last queue entry, with no starved grant
    if (starve_take && starve_pend < 0 && unposted + resv == CQD - 1) n_last_taken++;

    // commit
    if (starve_pend >= 0 && !(commit_valid && int'(commit_idx) == starve_pend)) begin
      fail($sformatf("starved head %0d not committed in the cycle after its grant", starve_pend));
    end
    if (cut_expect >= 0 && !(commit_valid && int'(commit_idx) == cut_expect)) begin
      fail($sformatf("head %0d did not cut through", cut_expect));
    end
    if (commit_valid) begin
      i = int'(commit_idx);
      n_commit++;
      if (!trk[i].act || trk[i].committed) fail($sformatf("commit of %0d not open", i));
      else begin
        if (trk[i].burst != commit_burst) fail($sformatf("commit %0d burst", i));
        if (starve_pend == i) n_starve++;
        else if (cut_expect == i) begin
          n_cut++;
          cut_due[i] = cycle + CUT_LATENCY;
        end else if (!cready[i] || snp_blk[i]) begin
          fail($sformatf("commit of %0d not live-ready", i));
        end
        if (!trk[i].relaxed && !earlier_committed(i)) begin
          fail($sformatf("strict line %0d committed before an earlier line", i));
        end
        if (trk[i].relaxed && !head[i]) n_relaxed_early++;
        if (unposted + resv + int'(starve_take) - int'(starve_pend == i) >= CQD) begin
          fail("commit queue overflow");
        end
      end
    end

    // unlink in chain order, only past committed lines
    for (int x = 0; x < NTRK; x++) begin
      if (unlink[x]) begin
        if (!trk[x].act || !trk[x].committed || trk[x].unlinked) begin
          fail($sformatf("unlink of %0d", x));
        end else if (!earlier_unlinked(x)) begin
          fail($sformatf("unlink of %0d before an earlier line", x));
        end
      end
    end

    // write data and post
    if (wd_valid) begin
      for (int x = 0; x < NTRK; x++) begin
        if (cut_due[x] >= 0 && int'(wd_tag) == x) cut_due[x] = -1;
      end
    end
    for (int x = 0; x < NTRK; x++) begin
      if (cut_due[x] >= 0 && cycle >= cut_due[x]) begin
        fail($sformatf("cut-through %0d not presented in time", x));
        cut_due[x] = -1;
      end
    end
    if (post_valid) begin
      logic   poison;
      logic   whole;
      logic   [STRB_W-1:0] be;
      logic   [DATA_W-1:0] data;
      wd_op_e op;
      n_post++;
      i = int'(post_idx);
      if (post_q.size() == 0) fail("post with nothing committed");
      else if (post_q[0] != i) fail($sformatf("post %0d out of commit order (%0d)", i, post_q[0]));
      else begin
        void'(post_q.pop_front());
        whole = trk[i].full || merged_m[i];
        poison = trk[i].wpoison || (merged_m[i] && trk[i].opoison);
        op = (trk[i].stash && whole && !poison && !trk[i].be_only) ? WD_WR_STASH : WD_WB;
        be = whole ? ALL_LANES : mask_m[i];
        data = data_m[i];
        if (merged_m[i]) begin
          for (int b = 0; b < STRB_W; b++) begin
            if (!mask_m[i][b]) data[8*b+:8] = old_m[i][8*b+:8];
          end
        end
        if (op == WD_WR_STASH) n_stash++;
        if (merged_m[i]) n_merged++;
        if (trk[i].starved && trk[i].old_here && !trk[i].full) n_starved_masked++;
        if (trk[i].posted) fail($sformatf("post %0d twice", i));
        if (int'(wd_tag) != i) fail($sformatf("post %0d tag %0d", i, wd_tag));
        if (wd_op != op) fail($sformatf("post %0d op %0d expected %0d", i, wd_op, op));
        if (wd_poison != poison) fail($sformatf("post %0d poison", i));
        if (wd_addr != trk[i].laddr) fail($sformatf("post %0d addr", i));
        if (wd_core != trk[i].core) fail($sformatf("post %0d core", i));
        if (post_burst != trk[i].burst) fail($sformatf("post %0d burst", i));
        if (wd_be != be) fail($sformatf("post %0d be", i));
        if (wd_data != data) fail($sformatf("post %0d data", i));
        if (stash_ev != (op == WD_WR_STASH)) fail($sformatf("post %0d stash event", i));
        if (poison_ev != poison) fail($sformatf("post %0d poison event", i));
      end
    end else if (stash_ev || poison_ev) begin
      fail("counter event without a post");
    end
  endtask

  // one clock cycle, reset driven low in it when asked
  task automatic step(input logic run);
    @(posedge clk);
    #1;
    cycle++;
    if (rst_n) apply_events();
    else clear_model();
    force_alloc = run && !rst_n;
    rst_n = run;
    rd_vld = ev_rd;
    rd_slot = ev_rd_slot;
    clear_events();
    drive_early();
    #2;
    drive_late();
    #1;
    check_outputs();
  endtask

  // line rate: every chain's lines ready at once, home always ready
  task automatic rate_phase();
    int lines;
    int first;
    int last;
    int posts;
    int i;
    lines = (NTRK * 3) / 4;
    wd_ready_pct = 100;
    phase = PH_RATE;
    for (int k = 0; k < lines; k++) begin
      i = k;
      kind[i] = KIND_FULL;
      trk[i] = '0;
      trk[i].act = 1'b1;
      trk[i].chain = CHAIN_W'(k % NCHAIN);
      trk[i].laddr = LADDR_W'(k);
      trk[i].burst = BURST_W'(k);
      trk[i].stash = k[0];
      trk[i].core = CORE_W'(k);
      trk[i].covered = 1'b1;
      seq[i] = next_seq;
      next_seq++;
      mask_m[i] = ALL_LANES;
      data_m[i] = rand_data();
    end
    // allocations to the chains, one a cycle
    for (int k = 0; k < lines; k++) begin
      @(posedge clk);
      #1;
      cycle++;
      if (commit_valid || post_valid) fail("commit before the lines are ready");
      alloc_done = 1'b1;
      alloc_idx = TW'(k);
      alloc_chain = CW'(k % NCHAIN);
      alloc_relaxed = 1'b0;
      clear_events();
      snp_blk = '0;
      grant_valid = 1'b0;
      wseg_done = 1'b0;
      starve_take = 1'b0;
      cbuf_gnt = 1'b0;
      for (int x = 0; x < NTRK; x++) cready[x] = 1'b0;
    end
    // all lines owned and written
    for (int k = 0; k < lines; k++) begin
      trk[k].own = OWN_HELD;
      trk[k].data_done = 1'b1;
      trk[k].data_slot = SLOT_W'(k);
      trk[k].full = 1'b1;
    end
    first = -1;
    last  = -1;
    posts = 0;
    for (int t = 0; t < 8 * lines + 64 && posts < lines; t++) begin
      step(1'b1);
      if (post_valid) begin
        if (first < 0) first = cycle;
        last = cycle;
        posts++;
      end
    end
    if (posts != lines) fail($sformatf("line rate: %0d of %0d lines posted", posts, lines));
    else if (last - first + 1 != lines) begin
      fail($sformatf("line rate: %0d lines in %0d cycles", lines, last - first + 1));
    end
  endtask

  // a ready head of chain 0 loses the commit slot to a starved commit of every other chain in
  // turn, and each of those chains then has a ready head as well
  task automatic steal_phase();
    int head_line;
    int ready_at;
    int steals;
    bit taken;
    alloc_pct = 0;
    gnt_pct = 0;
    loss_pct = 0;
    blk_pct = 0;
    wd_ready_pct = 100;
    phase = PH_STEAL;
    head_line = 0;
    for (int k = 0; k < 2 * NCHAIN - 1; k++) begin
      int c = (k + 1) / 2;
      kind[k] = KIND_FULL;
      trk[k] = '0;
      trk[k].act = 1'b1;
      trk[k].chain = CHAIN_W'(c);
      trk[k].laddr = LADDR_W'(k);
      trk[k].burst = BURST_W'(k);
      trk[k].covered = 1'b1;
      trk[k].data_done = 1'b1;
      trk[k].data_slot = SLOT_W'(k);
      trk[k].full = 1'b1;
      if (k % 2 == 1) begin
        trk[k].losses  = 2'd2;
        trk[k].starved = 1'b1;
      end else if (k != head_line) begin
        trk[k].own = OWN_HELD;
      end
      seq[k] = next_seq;
      next_seq++;
      sreq[k] = 1'b0;
      cut_due[k] = -1;
      mask_m[k] = ALL_LANES;
      data_m[k] = rand_data();
      @(posedge clk);
      #1;
      cycle++;
      alloc_done = 1'b1;
      alloc_idx = TW'(k);
      alloc_chain = CW'(c);
      alloc_relaxed = 1'b0;
      clear_events();
      snp_blk = '0;
      grant_valid = 1'b0;
      wseg_done = 1'b0;
      starve_take = 1'b0;
      cbuf_gnt = 1'b0;
      for (int x = 0; x < NTRK; x++) cready[x] = 1'b0;
    end

    // every starved head takes its reservation and requests
    taken = 1'b0;
    for (int t = 0; t < 64 * NCHAIN && !taken; t++) begin
      step(1'b1);
      taken = 1'b1;
      for (int k = 1; k < 2 * NCHAIN - 1; k += 2) begin
        if (!sreq[k]) taken = 1'b0;
      end
    end
    if (!taken) fail("steal: starved heads did not all take a reservation");

    // chain 0's head holds its line, and the starved grants follow one a cycle
    trk[head_line].own = OWN_HELD;
    ready_at = cycle + 1;
    steals = 0;
    for (int t = 0; t < 4 * (2 * NCHAIN + 4) && !trk[head_line].committed; t++) begin
      if (t >= 1 && t < NCHAIN) force_grant = 2 * t - 1;
      step(1'b1);
      if (commit_valid && starve_pend >= 0) steals++;
      if (commit_valid && int'(commit_idx) == head_line) begin
        // the interface's H counts from the grant, one cycle before the line is held
        if (cycle - ready_at + 1 > 3 + 2 * (2 * (NCHAIN - 1) + 1)) begin
          fail($sformatf("steal: head committed %0d cycles after it was held", cycle - ready_at));
        end
        if (steals < NCHAIN - 1) fail($sformatf("steal: only %0d starved commits met the head", steals));
        n_steal_wait = cycle - ready_at;
      end
    end
    if (n_steal_wait < 0) fail("steal: the head did not commit");
    force_grant = -1;
  endtask

  task automatic drain(input string what);
    int t;
    alloc_pct = 0;
    loss_pct = 1;
    blk_pct = 2;
    gnt_pct = 60;
    wd_ready_pct = 80;
    phase = PH_DRAIN;
    t = 0;
    // a few cycles always, so that events of the last cycle take effect
    while (count_act() != 0 || t < 4) begin
      step(1'b1);
      t++;
      if (t > DRAIN_LIMIT) begin
        $fatal(1, "cycle %0d: %s did not drain, %0d trackers active", cycle, what, count_act());
      end
    end
    if (post_q.size() != 0) fail("committed lines left unposted");
    if (read_q.size() != 0) fail("buffer reads left unread");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    next_seq = 0;
    n_commit = 0;
    n_post = 0;
    n_cut = 0;
    n_starve = 0;
    n_relaxed_early = 0;
    n_stash = 0;
    n_merged = 0;
    n_starved_masked = 0;
    n_last_taken = 0;
    n_starve_blocked = 0;
    n_steal_wait = -1;
    force_grant = -1;
    force_alloc = 1'b0;
    late_data = 1'b0;
    phase = PH_RANDOM;
    wd_ready_pct = 90;
    gnt_pct = 50;
    loss_pct = 10;
    blk_pct = 3;
    alloc_pct = 60;
    rst_n = 1'b0;
    clear_model();
    clear_events();
    cbuf_gnt = 1'b0;
    for (int k = 0; k < 3; k++) step(1'b0);

    // random traffic, a reset in the middle of it
    reset_at = $urandom_range(RANDOM_CYCLES / 4, RANDOM_CYCLES / 2);
    for (int t = 0; t < RANDOM_CYCLES; t++) begin
      if (t % 1000 == 0) begin
        wd_ready_pct = ($urandom_range(0, 2) == 0) ? 5 : 90;
        gnt_pct = $urandom_range(20, 90);
        loss_pct = $urandom_range(0, 20);
      end
      step(!(t == reset_at || t == reset_at + 1));
    end

    drain("random traffic");

    // sparse traffic with data after the grant, for cut-through
    phase = PH_RANDOM;
    late_data = 1'b1;
    alloc_pct = 5;
    gnt_pct = 90;
    wd_ready_pct = 100;
    loss_pct = 2;
    blk_pct = 1;
    for (int t = 0; t < RANDOM_CYCLES / 4; t++) step(1'b1);
    late_data = 1'b0;
    drain("sparse traffic");

    rate_phase();
    drain("line rate");
    steal_phase();
    drain("starved commits around a ready head");
    if (n_cut == 0) fail("no cut-through seen");
    if (n_starve == 0) fail("no starved commit seen");
    if (n_starve >= 8 && n_starve_blocked == 0) fail("no snoop block in a starved commit's cycle");
    if (n_relaxed_early == 0) fail("no early relaxed commit seen");
    if (n_merged == 0) fail("no merged line seen");
    // the queue fills only with more trackers than entries
    if (NTRK > CQD && n_last_taken == 0) fail("no reservation of the last queue entry seen");
    if ($test$plusargs("verbose")) begin
      $display("commits %0d posts %0d cut %0d starved %0d relaxed early %0d stash %0d merged %0d",
               n_commit, n_post, n_cut, n_starve, n_relaxed_early, n_stash, n_merged);
      $display("starved lines with old data, sent with byte enables %0d", n_starved_masked);
      $display("reservations of the last queue entry %0d", n_last_taken);
      $display("head held to commit past every starved commit %0d cycles", n_steal_wait);
    end
    if (errors != 0) $fatal(1, "TEST FAILED seed=%0d errors=%0d", seed, errors);
    $display("TEST PASSED seed=%0d", seed);
    $finish;
  end

  // cycle watchdog
  initial begin
    #(10 * 200000);
    $fatal(1, "watchdog: cycle limit reached");
  end

endmodule
