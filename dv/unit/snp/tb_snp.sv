module tb_snp;
  import bnt_pkg::*;

  localparam int NTRK = 8;
  localparam int TW = $clog2(NTRK);
  localparam int NLINE = 6;
  localparam int NTRACKED = 4;
  localparam int NSLOT = 16;
  localparam int RQ_DEPTH = 4;
  localparam int RUN_CYCLES = 30000;
  localparam int WATCHDOG = 64;
  localparam logic [LADDR_W-1:0] LINE_BASE = 58'h123_4567_89ab_c000;

  // directed events
  localparam int EV_NONE = 0;
  localparam int EV_GRANT = 1;
  localparam int EV_GRANT_D = 2;
  localparam int EV_COMMIT = 3;
  localparam int EV_POST = 4;
  localparam int EV_STARVE_GRANT = 5;

  // clock and reset
  logic clk;
  logic rst_n;
  int   cycle;
  bit   rst_prev;
  bit   after_reset;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  logic snp_valid;
  logic snp_ready;
  logic [SNP_TAG_W-1:0] snp_tag;
  logic [LADDR_W-1:0] snp_addr;
  logic sr_valid;
  logic sr_ready;
  sr_op_e sr_op;
  logic [SNP_TAG_W-1:0] sr_tag;
  logic sr_poison;
  logic [DATA_W-1:0] sr_data;
  logic scam_valid;
  logic [LADDR_W-1:0] scam_laddr;
  logic [NTRK-1:0] scam_match;
  trk_t trk[NTRK];
  logic [NTRK-1:0] snp_blk;
  logic loss_valid;
  logic [TW-1:0] loss_idx;
  logic rereq_valid;
  logic [TW-1:0] rereq_idx;
  logic sbuf_req;
  logic [SLOT_W-1:0] sbuf_slot;
  logic [DATA_W-1:0] buf_rdata;
  logic buf_rpoison;
  logic snoop_ev;
  logic hit_ev;
  logic starve_commit;
  logic [TW-1:0] starve_idx;

  bnt_snp #(
      .NTRK(NTRK)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_hp_snp_valid(snp_valid),
      .o_hp_snp_ready(snp_ready),
      .i_hp_snp_tag  (snp_tag),
      .i_hp_snp_addr (snp_addr),
      .o_hp_sr_valid (sr_valid),
      .i_hp_sr_ready (sr_ready),
      .o_hp_sr_op    (sr_op),
      .o_hp_sr_tag   (sr_tag),
      .o_hp_sr_poison(sr_poison),
      .o_hp_sr_data  (sr_data),
      .o_scam_valid  (scam_valid),
      .o_scam_laddr  (scam_laddr),
      .i_scam_match  (scam_match),
      .i_trk         (trk),
      .i_starve_commit(starve_commit),
      .i_starve_idx  (starve_idx),
      .o_snp_blk     (snp_blk),
      .o_loss_valid  (loss_valid),
      .o_loss_idx    (loss_idx),
      .o_rereq_valid (rereq_valid),
      .o_rereq_idx   (rereq_idx),
      .o_sbuf_req    (sbuf_req),
      .o_sbuf_slot   (sbuf_slot),
      .i_buf_rdata   (buf_rdata),
      .i_buf_rpoison (buf_rpoison),
      .o_snoop_ev    (snoop_ev),
      .o_hit_ev      (hit_ev)
  );

  // tracker model
  bit m_act[NTRK];
  int m_line[NTRK];
  bit m_wait[NTRK];
  own_e m_own[NTRK];
  bit m_upg[NTRK];
  bit m_pend_d[NTRK];
  bit m_old_here[NTRK];
  int m_slot[NTRK];
  bit m_committed[NTRK];
  bit m_posted[NTRK];
  bit m_rereq_wait[NTRK];
  int m_seq[NTRK];
  int m_starve_now;
  int m_starve_next;
  int seq_next;

  // buffer model
  logic [DATA_W-1:0] buf_mem[NSLOT];
  bit buf_pois[NSLOT];

  // cam model, registered compare
  logic [NTRK-1:0] match_r;

  // expected responses
  typedef struct {
    sr_op_e op;
    logic [SNP_TAG_W-1:0] tag;
    int idx;
    logic [DATA_W-1:0] data;
    bit poison;
    int t_hs;
    bit seen;
  } exp_t;

  exp_t exp_q[$];
  bit dec_pend;
  logic [SNP_TAG_W-1:0] dec_tag;
  int dec_t;
  int last_sr_hs;
  int owed_since;

  // traffic knobs, per mille
  int p_snp;
  int p_sr_ready;
  int p_alloc;
  int p_issue;
  int p_grant;
  int p_upg;
  int p_commit;
  int p_post;
  int p_release;
  int p_starve;
  bit hot_lines;
  bit check_ready_hi;

  // directed drive of one cycle
  bit dir_snp;
  logic [LADDR_W-1:0] dir_addr;
  int dir_ev;
  int dir_idx;
  int dir_exp;
  bit dir_exp_pend;
  int dir_exp_val;

  int errors;
  int snoops;
  int answers[4];
  int seed;

  function automatic logic [LADDR_W-1:0] line_addr(input int line);
    return LINE_BASE + LADDR_W'(line * 64 + 7);
  endfunction

  function automatic bit chance(input int per_mille);
    return ($urandom_range(999) < per_mille);
  endfunction

  function automatic logic [DATA_W-1:0] rand_line();
    logic [DATA_W-1:0] d;
    for (int w = 0; w < DATA_W / 32; w++) begin
      d[w*32+:32] = $urandom();
    end
    return d;
  endfunction

  // model to the dut's tracker view
  function automatic void drive_trk();
    for (int i = 0; i < NTRK; i++) begin
      trk[i] = '0;
      trk[i].act = m_act[i];
      trk[i].laddr = line_addr(m_line[i]);
      trk[i].wait_pred = m_wait[i];
      trk[i].own = m_own[i];
      trk[i].upg = m_upg[i];
      trk[i].old_vld = 1'b1;
      trk[i].old_slot = SLOT_W'(m_slot[i]);
      trk[i].old_here = m_old_here[i];
      trk[i].committed = m_committed[i];
      trk[i].posted = m_posted[i];
      trk[i].rereq_wait = m_rereq_wait[i];
      trk[i].data_done = 1'b1;
    end
  endfunction

  // answer by the snoop rules table
  function automatic sr_op_e rule(input int owner);
    if (owner < 0) begin
      return SR_MISS;
    end
    if (owner == m_starve_now) begin
      return SR_WB_PEND;
    end
    if (m_own[owner] == OWN_HELD && !m_committed[owner]) begin
      return m_old_here[owner] ? SR_INV_DATA : SR_INV;
    end
    if (m_committed[owner] && !m_posted[owner]) begin
      return SR_WB_PEND;
    end
    return SR_MISS;
  endfunction

  function automatic void model_reset();
    m_starve_now  = -1;
    m_starve_next = -1;
    for (int i = 0; i < NTRK; i++) begin
      m_act[i] = 1'b0;
      m_line[i] = 0;
      m_wait[i] = 1'b0;
      m_own[i] = OWN_IDLE;
      m_upg[i] = 1'b0;
      m_pend_d[i] = 1'b0;
      m_old_here[i] = 1'b0;
      m_slot[i] = i;
      m_committed[i] = 1'b0;
      m_posted[i] = 1'b0;
      m_rereq_wait[i] = 1'b0;
      m_seq[i] = 0;
    end
    match_r = '0;
    exp_q.delete();
    dec_pend   = 1'b0;
    last_sr_hs = -10;
    owed_since = -1;
  endfunction

  function automatic void set_knobs(input int mode);
    p_snp = 300;
    p_sr_ready = 700;
    p_alloc = 150;
    p_issue = 150;
    p_grant = 100;
    p_upg = 30;
    p_commit = 40;
    p_post = 60;
    p_release = 80;
    p_starve = 100;
    hot_lines = 1'b1;
    check_ready_hi = 1'b0;
    case (mode)
      0: begin
        p_snp = 0;
        p_alloc = 0;
        p_issue = 0;
        p_grant = 0;
        p_upg = 0;
        p_commit = 0;
        p_post = 0;
        p_release = 0;
        p_sr_ready = 1000;
      end
      2: begin
        p_snp = 1000;
        p_sr_ready = 1000;
      end
      3: begin
        p_snp = 900;
        p_sr_ready = 150;
      end
      default: ;
    endcase
  endfunction

  // one clock cycle: drive, check, advance the model
  task automatic step();
    bit snp_hs;
    bit sr_hs;
    int owner;
    int nowner;
    sr_op_e op;
    exp_t e;
    logic [NTRK-1:0] match_nxt;
    bit lost[NTRK];
    bit rel_line[NLINE];
    int line;
    int free_idx;
    logic [DATA_W-1:0] rdata_nxt;
    bit rpois_nxt;

    // inputs of this cycle
    drive_trk();
    starve_commit = (m_starve_now >= 0);
    starve_idx = TW'(m_starve_now);
    scam_match = match_r;
    if (dir_snp) begin
      snp_valid = 1'b1;
      snp_addr  = dir_addr;
    end else begin
      snp_valid = chance(p_snp);
      line = hot_lines ? $urandom_range(NLINE - 1) : $urandom_range(NTRACKED - 1);
      snp_addr = line_addr(line);
    end
    snp_tag  = SNP_TAG_W'($urandom());
    sr_ready = chance(p_sr_ready);
    #1;

    // reset: handshakes at a low edge are dropped, ports stay low in a reset cycle
    if (!rst_n || !rst_prev) begin
      if (!rst_prev && (snp_ready || sr_valid)) begin
        $error("cycle %0d: snoop ports active in reset", cycle);
        errors++;
      end
      after_reset = 1'b1;
      rst_prev = rst_n;
      model_reset();
      buf_rdata   = rand_line();
      buf_rpoison = 1'($urandom());
      @(posedge clk);
      #1;
      cycle++;
      return;
    end
    if (after_reset && !snp_ready) begin
      $error("cycle %0d: snoop not ready in the first cycle after reset", cycle);
      errors++;
    end
    after_reset = 1'b0;

    snp_hs = snp_valid && snp_ready;
    sr_hs = sr_valid && sr_ready;
    if (scam_valid !== snp_hs || (snp_hs && scam_laddr !== snp_addr)) begin
      $error("cycle %0d: cam port does not follow the snoop handshake", cycle);
      errors++;
    end
    if (check_ready_hi && !snp_ready) begin
      $error("cycle %0d: snoop ready low while every response is taken", cycle);
      errors++;
    end
    if (snp_hs && (exp_q.size() + int'(dec_pend)) >= RQ_DEPTH) begin
      $error("cycle %0d: snoop taken beyond the credit (%0d owed)", cycle,
             exp_q.size() + int'(dec_pend));
      errors++;
    end

    // decision
    owner  = -1;
    nowner = 0;
    for (int i = 0; i < NTRK; i++) begin
      if (match_r[i] && m_act[i] && !m_wait[i]) begin
        owner = i;
        nowner++;
      end
    end
    if (nowner > 1) begin
      $error("cycle %0d: testbench model has %0d owners on one line", cycle, nowner);
      errors++;
    end
    if (dec_pend) begin
      op = rule(owner);
      answers[op]++;
      if (dir_exp_pend && int'(op) != dir_exp_val) begin
        $error("cycle %0d: directed case expects %0d, rules give %0d", cycle, dir_exp_val, op);
        errors++;
      end
      dir_exp_pend = 1'b0;
      if (snp_blk !== match_r || snoop_ev !== 1'b1) begin
        $error("cycle %0d: snp_blk %b, match %b", cycle, snp_blk, match_r);
        errors++;
      end
      if (loss_valid !== (op == SR_INV || op == SR_INV_DATA) ||
          (loss_valid && loss_idx !== TW'(owner))) begin
        $error("cycle %0d: loss %b idx %0d, expected %s on %0d", cycle, loss_valid, loss_idx,
               op.name(), owner);
        errors++;
      end
      if (hit_ev !== (op != SR_MISS)) begin
        $error("cycle %0d: hit event %b for %s", cycle, hit_ev, op.name());
        errors++;
      end
      if (sbuf_req !== (op == SR_INV_DATA) ||
          (sbuf_req && sbuf_slot !== SLOT_W'(m_slot[owner]))) begin
        $error("cycle %0d: buffer read %b slot %0d for %s", cycle, sbuf_req, sbuf_slot, op.name());
        errors++;
      end
      e.op = op;
      e.tag = dec_tag;
      e.idx = owner;
      e.data = (op == SR_INV_DATA) ? buf_mem[m_slot[owner]] : '0;
      e.poison = (op == SR_INV_DATA) ? buf_pois[m_slot[owner]] : 1'b0;
      e.t_hs = dec_t;
      e.seen = 1'b0;
      exp_q.push_back(e);
    end else if (snp_blk !== '0 || snoop_ev || loss_valid || hit_ev || sbuf_req) begin
      $error("cycle %0d: decision outputs without a snoop", cycle);
      errors++;
    end

    // responses, latency and order
    if (sr_valid) begin
      if (exp_q.size() == 0) begin
        $error("cycle %0d: response with none owed", cycle);
        errors++;
      end else begin
        if (!exp_q[0].seen) begin
          int due;
          due = (exp_q[0].t_hs + 3 > last_sr_hs + 1) ? exp_q[0].t_hs + 3 : last_sr_hs + 1;
          if (cycle != due) begin
            $error("cycle %0d: response presented, due at %0d", cycle, due);
            errors++;
          end
          exp_q[0].seen = 1'b1;
        end
        if (sr_hs) begin
          e = exp_q.pop_front();
          if (sr_op !== e.op || sr_tag !== e.tag ||
              (e.op == SR_INV_DATA && (sr_data !== e.data || sr_poison !== e.poison))) begin
            $error("cycle %0d: response %s tag %0h, expected %s tag %0h", cycle, sr_op.name(),
                   sr_tag, e.op.name(), e.tag);
            errors++;
          end
          if (rereq_valid !== (e.op == SR_INV || e.op == SR_INV_DATA) ||
              (rereq_valid && rereq_idx !== TW'(e.idx))) begin
            $error("cycle %0d: rereq %b idx %0d for %s on %0d", cycle, rereq_valid, rereq_idx,
                   e.op.name(), e.idx);
            errors++;
          end
          last_sr_hs = cycle;
        end
      end
    end else begin
      if (exp_q.size() != 0 && cycle >= exp_q[0].t_hs + 3 && cycle >= last_sr_hs + 1) begin
        $error("cycle %0d: response owed since %0d not presented", cycle, exp_q[0].t_hs + 3);
        errors++;
      end
      if (rereq_valid) begin
        $error("cycle %0d: rereq without a response", cycle);
        errors++;
      end
    end
    if (sr_valid && !sr_hs && rereq_valid) begin
      $error("cycle %0d: rereq without a handshake", cycle);
      errors++;
    end

    // watchdog on owed responses
    if (exp_q.size() == 0 || sr_hs) begin
      owed_since = cycle;
    end else if (cycle - owed_since > WATCHDOG && p_sr_ready > 0) begin
      $fatal(1, "cycle %0d: no response for %0d cycles", cycle, WATCHDOG);
    end

    // cam compare on this cycle's table
    match_nxt = '0;
    if (snp_hs) begin
      for (int i = 0; i < NTRK; i++) begin
        match_nxt[i] = m_act[i] && (line_addr(m_line[i]) == snp_addr);
      end
      snoops++;
    end

    // buffer read data for the next cycle
    rdata_nxt = sbuf_req ? buf_mem[sbuf_slot[$clog2(NSLOT)-1:0]] : rand_line();
    rpois_nxt = sbuf_req ? buf_pois[sbuf_slot[$clog2(NSLOT)-1:0]] : 1'($urandom());

    // tracker events of this cycle, visible in the next
    for (int i = 0; i < NTRK; i++) begin
      lost[i] = loss_valid && (loss_idx == TW'(i));
    end
    for (int l = 0; l < NLINE; l++) begin
      rel_line[l] = 1'b0;
    end
    if (rereq_valid) begin
      m_rereq_wait[rereq_idx] = 1'b0;
    end
    m_starve_next = -1;
    for (int i = 0; i < NTRK; i++) begin
      if (i == m_starve_now) begin
        m_committed[i] = 1'b1;
      end else if (lost[i]) begin
        m_own[i] = m_upg[i] ? OWN_PEND : OWN_IDLE;
        m_pend_d[i] = m_upg[i];
        m_upg[i] = 1'b0;
        m_old_here[i] = 1'b0;
        m_rereq_wait[i] = 1'b1;
      end else if (dir_ev != EV_NONE && dir_idx == i) begin
        case (dir_ev)
          EV_GRANT, EV_GRANT_D: begin
            m_own[i] = OWN_HELD;
            m_upg[i] = 1'b0;
            m_old_here[i] = (dir_ev == EV_GRANT_D);
          end
          EV_STARVE_GRANT: begin
            m_own[i] = OWN_HELD;
            m_starve_next = i;
          end
          EV_COMMIT: m_committed[i] = 1'b1;
          EV_POST:   m_posted[i] = 1'b1;
          default:   ;
        endcase
      end else if (m_act[i]) begin
        if (m_own[i] == OWN_IDLE && !m_wait[i] && !m_rereq_wait[i]) begin
          if (chance(p_issue)) begin
            m_own[i] = OWN_PEND;
            m_pend_d[i] = 1'($urandom());
          end
        end else if (m_own[i] == OWN_PEND) begin
          if (chance(p_grant)) begin
            m_own[i] = OWN_HELD;
            m_old_here[i] = m_pend_d[i];
            if (!m_pend_d[i] && m_starve_next < 0 && chance(p_starve)) begin
              m_starve_next = i;
            end
          end
        end else if (m_own[i] == OWN_HELD && !m_committed[i]) begin
          if (m_upg[i]) begin
            if (chance(p_grant)) begin
              m_upg[i] = 1'b0;
              m_old_here[i] = 1'b1;
            end
          end else if (!m_old_here[i] && chance(p_upg)) begin
            m_upg[i] = 1'b1;
          end else if (!snp_blk[i] && chance(p_commit)) begin
            m_committed[i] = 1'b1;
          end
        end else if (m_committed[i] && !m_posted[i]) begin
          if (chance(p_post)) begin
            m_posted[i] = 1'b1;
          end
        end else if (m_posted[i] && chance(p_release)) begin
          m_act[i] = 1'b0;
          rel_line[m_line[i]] = 1'b1;
        end
      end
    end

    m_starve_now = m_starve_next;

    // a release wakes the oldest waiting tracker of its line
    for (int l = 0; l < NLINE; l++) begin
      if (rel_line[l]) begin
        int oldest;
        oldest = -1;
        for (int i = 0; i < NTRK; i++) begin
          if (m_act[i] && m_wait[i] && m_line[i] == l &&
              (oldest < 0 || m_seq[i] < m_seq[oldest])) begin
            oldest = i;
          end
        end
        if (oldest >= 0) begin
          m_wait[oldest] = 1'b0;
        end
      end
    end

    // allocation on a tracked line
    if (chance(p_alloc)) begin
      free_idx = -1;
      for (int i = 0; i < NTRK; i++) begin
        if (!m_act[i] && !match_nxt[i] && !scam_match[i] && free_idx < 0) begin
          free_idx = i;
        end
      end
      line = $urandom_range(NTRACKED - 1);
      if (free_idx >= 0 && !rel_line[line]) begin
        m_act[free_idx]  = 1'b1;
        m_line[free_idx] = line;
        m_wait[free_idx] = 1'b0;
        for (int i = 0; i < NTRK; i++) begin
          if (i != free_idx && m_act[i] && m_line[i] == line) begin
            m_wait[free_idx] = 1'b1;
          end
        end
        m_own[free_idx] = OWN_IDLE;
        m_upg[free_idx] = 1'b0;
        m_pend_d[free_idx] = 1'b0;
        m_old_here[free_idx] = 1'b0;
        m_slot[free_idx] = $urandom_range(NSLOT - 1);
        m_committed[free_idx] = 1'b0;
        m_posted[free_idx] = 1'b0;
        m_rereq_wait[free_idx] = 1'b0;
        m_seq[free_idx] = seq_next;
        seq_next++;
      end
    end

    // buffer content changes after the read
    if (chance(200)) begin
      int s;
      s = $urandom_range(NSLOT - 1);
      buf_mem[s] = rand_line();
      buf_pois[s] = 1'($urandom());
    end

    @(posedge clk);
    #1;
    cycle++;
    match_r = match_nxt;
    buf_rdata = rdata_nxt;
    buf_rpoison = rpois_nxt;
    dec_pend = snp_hs;
    dec_tag = snp_tag;
    dec_t = cycle - 1;
    if (dir_exp >= 0 && snp_hs) begin
      dir_exp_pend = 1'b1;
      dir_exp_val  = dir_exp;
    end
    dir_snp = 1'b0;
    dir_ev  = EV_NONE;
    dir_exp = -1;
  endtask

  task automatic idle(input int n);
    for (int k = 0; k < n; k++) begin
      step();
    end
  endtask

  // place one tracker in a known state, quiet traffic assumed
  task automatic place(input int idx, input int line, input own_e own, input bit old_here,
                       input bit committed, input bit posted);
    m_act[idx] = 1'b1;
    m_line[idx] = line;
    m_wait[idx] = 1'b0;
    m_own[idx] = own;
    m_upg[idx] = 1'b0;
    m_pend_d[idx] = 1'b0;
    m_old_here[idx] = old_here;
    m_committed[idx] = committed;
    m_posted[idx] = posted;
    m_rereq_wait[idx] = 1'b0;
    m_seq[idx] = seq_next;
    seq_next++;
  endtask

  // snoop in the same cycle as an event, expect an answer
  task automatic snoop_with(input int idx, input int ev, input sr_op_e expect_op);
    dir_snp  = 1'b1;
    dir_addr = line_addr(m_line[idx]);
    dir_ev   = ev;
    dir_idx  = idx;
    dir_exp  = int'(expect_op);
    step();
    idle(6);
  endtask

  task automatic directed();
    set_knobs(0);
    model_reset();
    idle(4);

    // grant in the handshake cycle
    place(0, 0, OWN_PEND, 1'b0, 1'b0, 1'b0);
    idle(1);
    snoop_with(0, EV_GRANT, SR_INV);
    place(1, 1, OWN_PEND, 1'b0, 1'b0, 1'b0);
    idle(1);
    snoop_with(1, EV_GRANT_D, SR_INV_DATA);

    // starved grant in the handshake cycle, commit in the decision cycle
    place(2, 2, OWN_PEND, 1'b0, 1'b0, 1'b0);
    idle(1);
    snoop_with(2, EV_STARVE_GRANT, SR_WB_PEND);

    // starved grant one cycle before the handshake, commit in the handshake cycle
    place(2, 2, OWN_PEND, 1'b0, 1'b0, 1'b0);
    idle(1);
    dir_ev  = EV_STARVE_GRANT;
    dir_idx = 2;
    step();
    snoop_with(2, EV_NONE, SR_WB_PEND);

    // commit in the handshake cycle
    place(3, 3, OWN_HELD, 1'b1, 1'b0, 1'b0);
    idle(1);
    snoop_with(3, EV_COMMIT, SR_WB_PEND);

    // post before the decision
    place(4, 0, OWN_HELD, 1'b0, 1'b1, 1'b0);
    m_act[0] = 1'b0;
    idle(1);
    snoop_with(4, EV_POST, SR_MISS);

    // snoop during an upgrade, and an untracked line
    place(5, 1, OWN_HELD, 1'b0, 1'b0, 1'b0);
    m_act[1] = 1'b0;
    m_upg[5] = 1'b1;
    idle(1);
    snoop_with(5, EV_NONE, SR_INV);
    dir_snp  = 1'b1;
    dir_addr = line_addr(NLINE - 1);
    dir_exp  = int'(SR_MISS);
    step();
    idle(6);
  endtask

  task automatic do_reset(input int n);
    rst_n = 1'b0;
    idle(n);
    rst_n = 1'b1;
    idle(1);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    snoops = 0;
    cycle = 0;
    seq_next = 0;
    rst_prev = 1'b1;
    dir_snp = 1'b0;
    dir_ev = EV_NONE;
    dir_exp = -1;
    dir_exp_pend = 1'b0;
    for (int s = 0; s < NSLOT; s++) begin
      buf_mem[s]  = rand_line();
      buf_pois[s] = 1'($urandom());
    end
    for (int k = 0; k < 4; k++) begin
      answers[k] = 0;
    end
    model_reset();
    set_knobs(0);
    snp_valid = 1'b0;
    sr_ready  = 1'b0;
    do_reset(3);

    directed();

    // random traffic, reset in mid-traffic, snoop in the first cycle after reset
    set_knobs(1);
    idle(RUN_CYCLES / 3);
    do_reset(1 + $urandom_range(2));
    set_knobs(1);
    dir_snp  = 1'b1;
    dir_addr = line_addr(0);
    idle(RUN_CYCLES / 3);

    // full rate, every response taken at once
    set_knobs(2);
    idle(20);
    check_ready_hi = 1'b1;
    idle(RUN_CYCLES / 6);

    // heavy backpressure, then reset with the queue full
    set_knobs(3);
    idle(RUN_CYCLES / 6);
    do_reset(1);
    dir_snp  = 1'b1;
    dir_addr = line_addr(1);
    set_knobs(2);
    check_ready_hi = 1'b1;
    idle(200);
    set_knobs(0);
    idle(20);

    if (answers[SR_MISS] == 0 || answers[SR_INV] == 0 || answers[SR_INV_DATA] == 0 ||
        answers[SR_WB_PEND] == 0) begin
      $error("answer not exercised: MISS %0d INV %0d INV_DATA %0d WB_PEND %0d", answers[SR_MISS],
             answers[SR_INV], answers[SR_INV_DATA], answers[SR_WB_PEND]);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED seed=%0d errors=%0d", seed, errors);
    end
    $display("TEST PASSED seed=%0d", seed);
    $finish;
  end

  // cycle watchdog
  initial begin
    #(10 * (RUN_CYCLES * 2 + 10000));
    $fatal(1, "watchdog: run did not finish");
  end

endmodule
