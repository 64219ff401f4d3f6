module tb_axi_split;
  import bnt_pkg::*;

  parameter int NTRK = NUM_TRK;
  parameter int NCHAIN = NUM_CHAIN;
  localparam int TW = $clog2(NTRK);

  localparam int WATCHDOG = 20000;
  localparam int MAX_CYCLES = 2000000;
  localparam int STALL_LIMIT = 1000;
  localparam int LAST_WAIT_MIN = 1000;
  localparam int LAST_FOLLOW_MIN = 2000;
  localparam logic [STRB_W-1:0] ALL_LANES = '1;

  // traffic modes
  localparam int MODE_IDLE = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_LINE = 2;

  // clock and reset
  logic clk;
  logic rst_n;
  int   rst_left;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // aw, w, b
  logic awvalid;
  logic awready;
  logic [ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [AWUSER_W-1:0] awuser;
  logic wvalid;
  logic wready;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic wlast;
  logic [WUSER_W-1:0] wuser;
  logic bvalid;
  logic bready;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;

  // ar, r
  logic arvalid;
  logic arready;
  logic [ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rvalid;
  logic rready;
  logic [ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  // internal ports
  logic stash_en;
  win_t win[NUM_WIN];
  logic alloc_valid;
  logic alloc_ready;
  seg_t alloc_seg;
  logic [TW-1:0] alloc_idx;
  logic wslot_vld;
  logic [SLOT_W-1:0] wslot_idx;
  logic wslot_take;
  logic wseg_valid;
  logic wseg_ready;
  logic [TW-1:0] wseg_idx;
  logic [SLOT_W-1:0] wseg_slot;
  logic [STRB_W-1:0] wseg_mask;
  logic wseg_poison;
  logic [DATA_W-1:0] wseg_data;
  logic commit_valid;
  logic [BURST_W-1:0] commit_burst;
  logic post_valid;
  logic [BURST_W-1:0] post_burst;
  logic rline_valid;
  logic rline_ready;
  logic [LADDR_W-1:0] rline_laddr;
  logic rdat_valid;
  logic rdat_ready;
  logic [DATA_W-1:0] rdat_data;
  logic rdat_poison;
  logic berr_ev;
  logic rerr_ev;

  bnt_axi_in #(
      .NTRK  (NTRK),
      .NCHAIN(NCHAIN)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_awvalid     (awvalid),
      .o_awready     (awready),
      .i_awid        (awid),
      .i_awaddr      (awaddr),
      .i_awlen       (awlen),
      .i_awsize      (awsize),
      .i_awburst     (awburst),
      .i_awuser      (awuser),
      .i_wvalid      (wvalid),
      .o_wready      (wready),
      .i_wdata       (wdata),
      .i_wstrb       (wstrb),
      .i_wlast       (wlast),
      .i_wuser       (wuser),
      .o_bvalid      (bvalid),
      .i_bready      (bready),
      .o_bid         (bid),
      .o_bresp       (bresp),
      .i_arvalid     (arvalid),
      .o_arready     (arready),
      .i_arid        (arid),
      .i_araddr      (araddr),
      .i_arlen       (arlen),
      .i_arsize      (arsize),
      .i_arburst     (arburst),
      .o_rvalid      (rvalid),
      .i_rready      (rready),
      .o_rid         (rid),
      .o_rdata       (rdata),
      .o_rresp       (rresp),
      .o_rlast       (rlast),
      .i_stash_en    (stash_en),
      .i_win         (win),
      .o_alloc_valid (alloc_valid),
      .i_alloc_ready (alloc_ready),
      .o_alloc_seg   (alloc_seg),
      .i_alloc_idx   (alloc_idx),
      .i_wslot_vld   (wslot_vld),
      .i_wslot_idx   (wslot_idx),
      .o_wslot_take  (wslot_take),
      .o_wseg_valid  (wseg_valid),
      .i_wseg_ready  (wseg_ready),
      .o_wseg_idx    (wseg_idx),
      .o_wseg_slot   (wseg_slot),
      .o_wseg_mask   (wseg_mask),
      .o_wseg_poison (wseg_poison),
      .o_wseg_data   (wseg_data),
      .i_commit_valid(commit_valid),
      .i_commit_burst(commit_burst),
      .i_post_valid  (post_valid),
      .i_post_burst  (post_burst),
      .o_rline_valid (rline_valid),
      .i_rline_ready (rline_ready),
      .o_rline_laddr (rline_laddr),
      .i_rdat_valid  (rdat_valid),
      .o_rdat_ready  (rdat_ready),
      .i_rdat_data   (rdat_data),
      .i_rdat_poison (rdat_poison),
      .o_berr_ev     (berr_ev),
      .o_rerr_ev     (rerr_ev)
  );

  // random numbers, independent of the simulator
  int unsigned rng;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'(rnd() % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'(rnd() % 100) < pct;
  endfunction

  function automatic logic [63:0] rnd64();
    return {rnd(), rnd()};
  endfunction

  function automatic logic [DATA_W-1:0] rnd_line();
    logic [DATA_W-1:0] v;
    for (int i = 0; i < DATA_W / 32; i++) begin
      v[32*i+:32] = rnd();
    end
    return v;
  endfunction

  // axi beat model: address and byte lanes of beat n
  function automatic logic [63:0] beat_addr(logic [63:0] addr, int size, int len, int btype, int n);
    logic [63:0] nb;
    logic [63:0] total;
    logic [63:0] bound;
    logic [63:0] a;
    nb = 64'(1) << size;
    if (btype == int'(BURST_FIXED) || n == 0) begin
      return addr;
    end
    a = (addr & ~(nb - 1)) + 64'(n) * nb;
    if (btype == int'(BURST_WRAP)) begin
      total = nb * 64'(len + 1);
      bound = addr & ~(total - 1);
      if (a >= bound + total) begin
        a = a - total;
      end
    end
    return a;
  endfunction

  function automatic logic [STRB_W-1:0] beat_lanes(logic [63:0] a, int size);
    logic [63:0] nb;
    int lower;
    int upper;
    logic [STRB_W-1:0] m;
    nb = 64'(1) << size;
    lower = int'(a[5:0]);
    upper = int'((((a & ~(nb - 1)) + nb - 1) & 64'h3f));
    m = '0;
    for (int i = lower; i <= upper; i++) begin
      m[i] = 1'b1;
    end
    return m;
  endfunction

  function automatic logic [DATA_W-1:0] lanes_to_bits(logic [STRB_W-1:0] m);
    logic [DATA_W-1:0] v;
    for (int i = 0; i < STRB_W; i++) begin
      v[8*i+:8] = {8{m[i]}};
    end
    return v;
  endfunction

  // model records
  typedef struct {
    int id;
    logic [63:0] addr;
    int len;
    int size;
    int btype;
    logic [7:0] user;
    bit hold;
    int aw_cycle;
    int first_seg;
    int nseg;
    int dut_idx;
    bit poison;
    int ncommit;
    int npost;
    int wbeats;
    bit dead;
  } wburst_t;

  typedef struct {
    int burst;
    logic [LADDR_W-1:0] laddr;
    int nbeats;
    bit covered;
    bit last;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] mask;
    bit poison;
    int beats_sent;
    int trk;
    int slot;
    int ready_at;
  } wseg_t;

  typedef struct {
    int id;
    logic [63:0] addr;
    int len;
    int size;
    int btype;
    int ar_cycle;
    int burst_limit;
    int start_cycle;
    int first_run;
    int nruns;
    bit started;
  } rburst_t;

  typedef struct {
    int ar;
    logic [LADDR_W-1:0] laddr;
    int nbeats;
    bit last;
    logic [DATA_W-1:0] data;
    bit poison;
    bit presented;
  } rrun_t;

  typedef struct {
    int run;
    int ready_at;
  } rline_t;

  typedef struct {
    int id;
    logic [63:0] addr;
    int len;
    int size;
    int btype;
    logic [7:0] user;
    bit hold;
  } awreq_t;

  wburst_t wb[$];
  wseg_t ws[$];
  rburst_t rb[$];
  rrun_t rr[$];

  // per-id open bursts in aw order
  int id_open[NUM_ID][$];
  int id_chain[NUM_ID];

  // scripted requests, then random ones
  awreq_t aw_script[$];
  awreq_t ar_script[$];
  awreq_t aw_cur;
  awreq_t ar_cur;
  bit aw_has;
  bit ar_has;

  // pointers into the model
  int alloc_ptr;
  int wseg_ptr;
  int wseg_due;
  int w_burst_q[$];
  int w_beat;
  int w_seg;
  int w_seg_beat;
  int rline_ptr;
  int r_run;
  int r_beat;
  rline_t line_q[$];

  // stand-in pools and event queues
  int trk_free[$];
  int slot_free[$];
  int commit_q[$];
  int post_q[$];
  int commit_seg;
  int post_seg;

  // knobs
  int mode;
  int aw_budget;
  int ar_budget;
  int id_lo;
  int id_hi;
  int pct_aw;
  int pct_w;
  int pct_b;
  int pct_ar;
  int pct_r;
  int pct_alloc;
  int pct_slot;
  int pct_wseg;
  int pct_rline;
  int pct_poison;
  int pct_rpoison;
  int commit_dly;
  int post_dly;
  int line_dly;
  int hold_until;
  bit trk_random;

  // statistics and checks
  int cycle;
  int errors;
  int last_progress;
  int rerr_seen;
  int rerr_exp;
  int chain_wait;
  int btab_wait;
  int resets;
  int first_aw_checks;
  bit first_after_reset;
  bit release_cycle;
  bit in_reset;
  bit verbose;
  int seed;
  int meas_on;
  int meas_cycles;
  int meas_allocs;
  int meas_wsegs;
  int meas_bubbles;
  int meas_carry;
  bit meas_gap;
  bit meas_seen;
  int held_ar;
  int b_stall[NUM_ID];
  int ar_stall;
  int narrow_rbeats;
  int wrap_segs;
  int fixed_segs;
  int cross_4k;
  int last_waits;
  int last_follows;

  `define TB_ERR(msg) \
    begin \
      errors++; \
      $error("cycle %0d: %s", cycle, msg); \
    end

  // window match of a line
  function automatic void stash_of(logic [LADDR_W-1:0] laddr, logic [7:0] user, output bit stash,
                                   output logic [CORE_W-1:0] core);
    bit hit;
    logic [CORE_W-1:0] wcore;
    hit   = 1'b0;
    wcore = '0;
    for (int w = 0; w < NUM_WIN; w++) begin
      if (!hit && win[w].en && laddr >= win[w].base && laddr <= win[w].limit) begin
        hit   = 1'b1;
        wcore = win[w].core;
      end
    end
    stash = stash_en && (user[AWUSER_STASH] || hit);
    core  = user[AWUSER_STASH] ? user[AWUSER_CORE_LSB+:CORE_W] : wcore;
  endfunction

  // segments of a write burst: runs of beats on one line
  function automatic void add_segments(int b);
    logic [63:0] a;
    logic [LADDR_W-1:0] line;
    logic [STRB_W-1:0] span;
    wseg_t s;
    wb[b].first_seg = ws.size();
    wb[b].nseg = 0;
    span = '0;
    for (int n = 0; n <= wb[b].len; n++) begin
      a = beat_addr(wb[b].addr, wb[b].size, wb[b].len, wb[b].btype, n);
      line = a[63:6];
      if (n == 0 || line != s.laddr) begin
        if (n != 0) begin
          s.covered = span == ALL_LANES;
          ws.push_back(s);
          wb[b].nseg++;
        end
        s.burst = b;
        s.laddr = line;
        s.nbeats = 0;
        s.last = 1'b0;
        s.data = '0;
        s.mask = '0;
        s.poison = 1'b0;
        s.beats_sent = 0;
        s.trk = -1;
        s.slot = -1;
        s.ready_at = 0;
        span = '0;
      end
      s.nbeats++;
      span |= beat_lanes(a, wb[b].size);
    end
    s.covered = span == ALL_LANES;
    s.last = 1'b1;
    ws.push_back(s);
    wb[b].nseg++;
    if (wb[b].btype == int'(BURST_WRAP) && wb[b].nseg > 1) wrap_segs += wb[b].nseg;
    if (wb[b].btype == int'(BURST_FIXED)) fixed_segs += wb[b].nseg;
    if (wb[b].addr[63:12] != beat_addr(
            wb[b].addr, wb[b].size, wb[b].len, wb[b].btype, wb[b].len
        ) >> 12) begin
      cross_4k++;
    end
  endfunction

  // line runs of a read burst
  function automatic void add_runs(int k);
    logic [63:0] a;
    logic [LADDR_W-1:0] line;
    rrun_t run;
    rb[k].first_run = rr.size();
    rb[k].nruns = 0;
    for (int n = 0; n <= rb[k].len; n++) begin
      a = beat_addr(rb[k].addr, rb[k].size, rb[k].len, rb[k].btype, n);
      line = a[63:6];
      if (n == 0 || line != run.laddr) begin
        if (n != 0) begin
          rr.push_back(run);
          rb[k].nruns++;
        end
        run.ar = k;
        run.laddr = line;
        run.nbeats = 0;
        run.last = 1'b0;
        run.data = '0;
        run.poison = 1'b0;
        run.presented = 1'b0;
      end
      run.nbeats++;
    end
    run.last = 1'b1;
    rr.push_back(run);
    rb[k].nruns++;
    if (rb[k].size < 6) narrow_rbeats += rb[k].len + 1;
  endfunction

  // random burst
  logic [63:0] region[4];

  function automatic awreq_t rnd_burst(bit line_mode);
    awreq_t q;
    logic [63:0] nb;
    int lens[4];
    lens   = '{1, 3, 7, 15};
    q.id   = urange(id_lo, id_hi);
    q.hold = 1'b0;
    q.user = 8'(rnd());
    if (line_mode) begin
      q.btype = int'(BURST_INCR);
      q.size = 6;
      q.len = urange(3, 15);
      q.addr = region[rnd()%4] + {rnd() % 1024, 6'd0};
      q.user[AWUSER_RELAXED] = chance(20);
      return q;
    end
    case (rnd() % 10)
      0, 1: q.btype = int'(BURST_WRAP);
      2: q.btype = int'(BURST_FIXED);
      default: q.btype = int'(BURST_INCR);
    endcase
    q.size = chance(40) ? 6 : urange(0, 6);
    nb = 64'(1) << q.size;
    case (rnd() % 10)
      0, 1, 2, 3: q.len = urange(0, 3);
      4, 5, 6: q.len = urange(0, 15);
      7, 8: q.len = urange(0, 63);
      default: q.len = urange(0, 255);
    endcase
    q.addr = region[rnd()%4] + 64'(rnd() % 65536);
    if (chance(30)) begin
      // land near a 4 KiB boundary
      q.addr = {q.addr[63:12], 12'd0} + 64'h1000 - 64'(urange(1, 300));
    end else if (chance(5)) begin
      // or near a 256 KiB boundary, where the line address carries past its low 12 bits
      q.addr = {q.addr[63:18], 18'd0} + 64'h40000 - 64'(urange(1, 300));
    end
    if (q.btype == int'(BURST_WRAP)) begin
      q.len  = lens[rnd()%4];
      q.addr = q.addr & ~(nb - 1);
    end
    // axi4 limits fixed bursts to 16 beats
    if (q.btype == int'(BURST_FIXED) && q.len > 15) begin
      q.len = urange(0, 15);
    end
    return q;
  endfunction

  function automatic int open_ids();
    int n;
    n = 0;
    for (int i = 0; i < NUM_ID; i++) begin
      if (id_open[i].size() != 0) n++;
    end
    return n;
  endfunction

  function automatic int open_bursts();
    int n;
    n = 0;
    for (int i = 0; i < NUM_ID; i++) begin
      n += id_open[i].size();
    end
    return n;
  endfunction

  function automatic bit pending();
    return aw_has || ar_has || aw_script.size() != 0 || ar_script.size() != 0 ||
        open_bursts() != 0 || r_run != rr.size() || w_burst_q.size() != 0;
  endfunction

  // everything the model holds goes away with a reset
  function automatic void model_reset();
    for (int b = 0; b < wb.size(); b++) begin
      wb[b].dead = 1'b1;
    end
    for (int i = 0; i < NUM_ID; i++) begin
      id_open[i].delete();
      id_chain[i] = -1;
    end
    aw_script.delete();
    ar_script.delete();
    aw_has = 1'b0;
    ar_has = 1'b0;
    alloc_ptr = ws.size();
    wseg_ptr = ws.size();
    wseg_due = -1;
    w_burst_q.delete();
    w_beat = 0;
    w_seg = 0;
    w_seg_beat = 0;
    rline_ptr = rr.size();
    r_run = rr.size();
    r_beat = 0;
    line_q.delete();
    trk_free.delete();
    for (int t = 0; t < NTRK; t++) begin
      trk_free.push_back(t);
    end
    slot_free.delete();
    for (int s = 0; s < NUM_SLOT; s++) begin
      slot_free.push_back(s);
    end
    commit_q.delete();
    post_q.delete();
    commit_seg = -1;
    post_seg   = -1;
    rerr_seen  = 0;
    rerr_exp   = 0;
  endfunction

  function automatic void drive_idle();
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    bready <= 1'b0;
    arvalid <= 1'b0;
    rready <= 1'b0;
    alloc_ready <= 1'b0;
    wslot_vld <= 1'b0;
    wseg_ready <= 1'b0;
    commit_valid <= 1'b0;
    post_valid <= 1'b0;
    rline_ready <= 1'b0;
    rdat_valid <= 1'b0;
  endfunction

  // outputs in reset
  task automatic check_reset_outputs();
    if (awready || wready || bvalid || arready || rvalid || alloc_valid || wslot_take ||
        wseg_valid || rline_valid || rdat_ready || berr_ev || rerr_ev) begin
      `TB_ERR("a valid or ready is high in reset")
    end
  endtask

  // a finished burst gets its b, and a read whose writes committed starts
  task automatic check_stalls();
    bit ready;
    int k;
    for (int i = 0; i < NUM_ID; i++) begin
      if (id_open[i].size() != 0 && pct_b != 0 &&
          wb[id_open[i][0]].npost == wb[id_open[i][0]].nseg) begin
        b_stall[i]++;
        if (b_stall[i] == STALL_LIMIT) `TB_ERR($sformatf("b of id %0d held back", i))
      end else begin
        b_stall[i] = 0;
      end
    end
    ready = 1'b0;
    if (rline_ptr < rr.size()) begin
      k = rr[rline_ptr].ar;
      ready = !rb[k].started;
      for (int j = 0; j < id_open[rb[k].id].size(); j++) begin
        int b;
        b = id_open[rb[k].id][j];
        if (b < rb[k].burst_limit && wb[b].ncommit != wb[b].nseg) ready = 1'b0;
      end
    end
    if (ready) begin
      ar_stall++;
      if (ar_stall == STALL_LIMIT) `TB_ERR("read held back after its writes committed")
    end else begin
      ar_stall = 0;
    end
  endtask

  // a last beat waits while a segment write is held
  task automatic check_last_beat();
    int k;
    if (w_burst_q.size() == 0) return;
    k = wb[w_burst_q[0]].first_seg + w_seg;
    if (w_seg_beat != ws[k].nbeats - 1 || !wseg_valid || wseg_ready) return;
    if (wvalid) last_waits++;
    if (wready) begin
      `TB_ERR($sformatf("wready for the last beat of segment %0d while segment write %0d is held",
                        k, wseg_ptr))
    end
  endtask

  // segment presented in the cycle after its last beat
  task automatic check_wseg_due();
    if (wseg_due < 0) return;
    if (!wseg_valid || int'(wseg_idx) != ws[wseg_due].trk || wseg_ptr != wseg_due) begin
      `TB_ERR($sformatf(
                  "segment write %0d not presented after its last beat: got valid %b trk %0d, want trk %0d, %0d earlier unwritten",
                  wseg_due, wseg_valid, wseg_idx, ws[wseg_due].trk, wseg_due - wseg_ptr))
    end
    wseg_due = -1;
  endtask

  // aw handshake
  task automatic on_aw();
    wburst_t b;
    int k;
    b.id = aw_cur.id;
    b.addr = aw_cur.addr;
    b.len = aw_cur.len;
    b.size = aw_cur.size;
    b.btype = aw_cur.btype;
    b.user = aw_cur.user;
    b.hold = aw_cur.hold;
    b.aw_cycle = cycle;
    b.dut_idx = -1;
    b.poison = 1'b0;
    b.ncommit = 0;
    b.npost = 0;
    b.wbeats = 0;
    b.dead = 1'b0;
    wb.push_back(b);
    k = wb.size() - 1;
    add_segments(k);
    id_open[b.id].push_back(k);
    w_burst_q.push_back(k);
    aw_has = 1'b0;
    if (aw_budget > 0) aw_budget--;
  endtask

  // segment i is the first of an INCR burst that goes on past the 256 KiB boundary after it
  function automatic bit carry_first(int i);
    wseg_t s;
    if (i >= ws.size()) return 1'b0;
    s = ws[i];
    return wb[s.burst].first_seg == i && wb[s.burst].btype == int'(BURST_INCR) && !s.last &&
        (&s.laddr[11:0]);
  endfunction

  // segment offered to the tracker allocator
  task automatic on_alloc();
    wseg_t s;
    bit stash;
    logic [CORE_W-1:0] core;
    int b;
    if (alloc_ptr >= ws.size()) begin
      `TB_ERR("allocation with no segment expected")
      return;
    end
    s = ws[alloc_ptr];
    b = s.burst;
    stash_of(s.laddr, wb[b].user, stash, core);
    if (alloc_seg.laddr !== s.laddr || alloc_seg.covered !== s.covered ||
        alloc_seg.last !== s.last || alloc_seg.relaxed !== wb[b].user[AWUSER_RELAXED] ||
        alloc_seg.stash !== stash || alloc_seg.core !== core) begin
      `TB_ERR(
          $sformatf(
              "segment %0d of burst %0d: got laddr %h cov %b last %b rel %b stash %b core %0d, want %h %b %b %b %b %0d",
              alloc_ptr - wb[b].first_seg, b, alloc_seg.laddr, alloc_seg.covered, alloc_seg.last,
              alloc_seg.relaxed, alloc_seg.stash, alloc_seg.core, s.laddr, s.covered, s.last,
              wb[b].user[AWUSER_RELAXED], stash, core))
    end
    if (int'(alloc_seg.chain) >= NCHAIN) begin
      `TB_ERR("chain out of range")
    end
    if (id_chain[wb[b].id] < 0) begin
      for (int i = 0; i < NUM_ID; i++) begin
        if (i != wb[b].id && id_open[i].size() != 0 && id_chain[i] == int'(alloc_seg.chain)) begin
          `TB_ERR($sformatf("chain %0d given to id %0d while id %0d holds it", alloc_seg.chain,
                            wb[b].id, i))
        end
      end
      id_chain[wb[b].id] = int'(alloc_seg.chain);
    end else if (id_chain[wb[b].id] != int'(alloc_seg.chain)) begin
      `TB_ERR($sformatf("id %0d moved from chain %0d to %0d", wb[b].id, id_chain[wb[b].id],
                        alloc_seg.chain))
    end
    if (wb[b].dut_idx < 0) begin
      for (int i = 0; i < NUM_ID; i++) begin
        for (int j = 0; j < id_open[i].size(); j++) begin
          if (id_open[i][j] != b && wb[id_open[i][j]].dut_idx == int'(alloc_seg.burst)) begin
            `TB_ERR("burst entry shared by two open bursts")
          end
        end
      end
      wb[b].dut_idx = int'(alloc_seg.burst);
    end else if (wb[b].dut_idx != int'(alloc_seg.burst)) begin
      `TB_ERR("burst entry changed within a burst")
    end
    ws[alloc_ptr].trk = int'(alloc_idx);
    foreach (trk_free[i]) begin
      if (trk_free[i] == int'(alloc_idx)) begin
        trk_free.delete(i);
        break;
      end
    end
    alloc_ptr++;
  endtask

  // w beat handshake
  task automatic on_w();
    int b;
    int k;
    b = w_burst_q[0];
    k = wb[b].first_seg + w_seg;
    if (wslot_take !== (w_seg_beat == 0)) begin
      `TB_ERR("data slot not taken exactly at a segment's first beat")
    end
    if (k >= alloc_ptr) begin
      `TB_ERR("w beat accepted before its segment was allocated")
    end
    if (w_seg_beat == 0) begin
      ws[k].slot = int'(wslot_idx);
      foreach (slot_free[i]) begin
        if (slot_free[i] == int'(wslot_idx)) begin
          slot_free.delete(i);
          break;
        end
      end
    end
    for (int i = 0; i < STRB_W; i++) begin
      if (wstrb[i]) ws[k].data[8*i+:8] = wdata[8*i+:8];
    end
    ws[k].mask |= wstrb;
    ws[k].poison |= wuser[0];
    ws[k].beats_sent++;
    wb[b].poison |= wuser[0];
    w_beat++;
    w_seg_beat++;
    if (w_seg_beat == ws[k].nbeats) begin
      wseg_due = k;
      if (wseg_valid && wseg_ready) last_follows++;
      w_seg++;
      w_seg_beat = 0;
    end
    if (w_beat > wb[b].len) begin
      void'(w_burst_q.pop_front());
      w_beat = 0;
      w_seg = 0;
      w_seg_beat = 0;
    end
  endtask

  // segment write into the buffer
  task automatic on_wseg();
    wseg_t s;
    logic [DATA_W-1:0] bits;
    if (wseg_ptr >= alloc_ptr) begin
      `TB_ERR("segment write with no allocated segment")
      return;
    end
    s = ws[wseg_ptr];
    bits = lanes_to_bits(s.mask);
    if (s.beats_sent != s.nbeats) begin
      `TB_ERR("segment written before its last beat")
    end
    if (int'(wseg_idx) != s.trk || int'(wseg_slot) != s.slot || wseg_mask !== s.mask ||
        wseg_poison !== s.poison || (wseg_data & bits) !== (s.data & bits)) begin
      `TB_ERR($sformatf(
                  "segment write %0d: got trk %0d slot %0d mask %h poison %b, want %0d %0d %h %b%s",
                  wseg_ptr, wseg_idx, wseg_slot, wseg_mask, wseg_poison, s.trk, s.slot, s.mask,
                  s.poison, ((wseg_data & bits) !== (s.data & bits)) ? ", data differs" : ""))
    end
    ws[wseg_ptr].ready_at = cycle + urange(0, commit_dly);
    commit_q.push_back(wseg_ptr);
    wseg_ptr++;
  endtask

  // b handshake
  task automatic on_b();
    int b;
    if (id_open[bid].size() == 0) begin
      `TB_ERR($sformatf("b on id %0d with no open burst", bid))
      return;
    end
    b = id_open[bid][0];
    if (wb[b].npost != wb[b].nseg) begin
      `TB_ERR($sformatf("b on id %0d before every line posted (%0d of %0d)", bid, wb[b].npost,
                        wb[b].nseg))
    end
    if (bresp !== (wb[b].poison ? RESP_SLVERR : RESP_OKAY)) begin
      `TB_ERR($sformatf("bresp %0d on id %0d, poison %b", bresp, bid, wb[b].poison))
    end
    if (berr_ev !== (bresp == RESP_SLVERR)) begin
      `TB_ERR("berr event does not match the b handshake")
    end
    void'(id_open[bid].pop_front());
    if (id_open[bid].size() == 0) id_chain[bid] = -1;
  endtask

  // ar handshake
  task automatic on_ar();
    rburst_t a;
    int k;
    a.id = ar_cur.id;
    a.addr = ar_cur.addr;
    a.len = ar_cur.len;
    a.size = ar_cur.size;
    a.btype = ar_cur.btype;
    a.ar_cycle = cycle;
    a.burst_limit = wb.size();
    a.started = 1'b0;
    a.start_cycle = 0;
    rb.push_back(a);
    k = rb.size() - 1;
    add_runs(k);
    ar_has = 1'b0;
    if (ar_budget > 0) ar_budget--;
  endtask

  // line request
  task automatic on_rline();
    rline_t l;
    int k;
    if (rline_ptr >= rr.size()) begin
      `TB_ERR("line request with no read expected")
      return;
    end
    k = rr[rline_ptr].ar;
    if (rline_laddr !== rr[rline_ptr].laddr) begin
      `TB_ERR($sformatf("line request %h, want %h", rline_laddr, rr[rline_ptr].laddr))
    end
    if (!rb[k].started) begin
      rb[k].started = 1'b1;
      rb[k].start_cycle = cycle;
      for (int j = 0; j < id_open[rb[k].id].size(); j++) begin
        int b;
        b = id_open[rb[k].id][j];
        if (b < rb[k].burst_limit && wb[b].ncommit != wb[b].nseg) begin
          `TB_ERR($sformatf("read on id %0d started before write burst %0d committed", rb[k].id, b))
        end
      end
    end
    rr[rline_ptr].data = rnd_line();
    rr[rline_ptr].poison = chance(pct_rpoison);
    l.run = rline_ptr;
    l.ready_at = cycle + urange(1, line_dly);
    line_q.push_back(l);
    rline_ptr++;
  endtask

  // r beat
  task automatic on_r();
    rrun_t run;
    bit want_last;
    if (r_run >= rline_ptr || !rr[r_run].presented) begin
      `TB_ERR("r beat before its line was presented")
      return;
    end
    run = rr[r_run];
    want_last = run.last && (r_beat == run.nbeats - 1);
    if (rid !== ID_W'(rb[run.ar].id) || rdata !== run.data || rlast !== want_last ||
        rresp !== (run.poison ? RESP_SLVERR : RESP_OKAY)) begin
      `TB_ERR($sformatf("r beat %0d of line %0d: id %0d last %b resp %0d, want %0d %b %0d%s",
                        r_beat, r_run, rid, rlast, rresp, rb[run.ar].id, want_last,
                        run.poison ? RESP_SLVERR : RESP_OKAY,
                        (rdata !== run.data) ? ", data differs" : ""))
    end
    r_beat++;
    if (r_beat == run.nbeats) begin
      r_beat = 0;
      r_run++;
    end
  endtask

  task automatic on_commit();
    int b;
    b = ws[commit_seg].burst;
    wb[b].ncommit++;
    ws[commit_seg].ready_at = cycle + urange(1, post_dly);
    post_q.push_back(commit_seg);
  endtask

  task automatic on_post();
    int b;
    b = ws[post_seg].burst;
    wb[b].npost++;
    trk_free.push_back(ws[post_seg].trk);
    slot_free.push_back(ws[post_seg].slot);
  endtask

  // pick an eligible entry of an event queue
  function automatic int pick_event(ref int q[$], output int seg);
    for (int i = 0; i < q.size() && i < 8; i++) begin
      int k;
      int j;
      j = (i == 0 && q.size() > 1 && chance(30)) ? 1 : i;
      k = q[j];
      if (ws[k].ready_at <= cycle && !(wb[ws[k].burst].hold && cycle < hold_until)) begin
        seg = k;
        q.delete(j);
        return 1;
      end
    end
    seg = -1;
    return 0;
  endfunction

  // next w beat
  task automatic drive_w();
    int b;
    int k;
    logic [63:0] a;
    logic [STRB_W-1:0] lanes;
    if (wvalid && !wready) begin
      return;
    end
    if (w_burst_q.size() == 0 || !chance(pct_w)) begin
      wvalid <= 1'b0;
      return;
    end
    b = w_burst_q[0];
    k = wb[b].first_seg + w_seg;
    a = beat_addr(wb[b].addr, wb[b].size, wb[b].len, wb[b].btype, w_beat);
    lanes = beat_lanes(a, wb[b].size);
    wvalid <= 1'b1;
    wdata  <= rnd_line();
    case (rnd() % 8)
      0: wstrb <= lanes & rnd64();
      1: wstrb <= '0;
      default: wstrb <= lanes;
    endcase
    if (mode == MODE_LINE) wstrb <= lanes;
    wlast <= w_beat == wb[b].len;
    wuser <= chance(pct_poison);
    if (k >= ws.size()) `TB_ERR("w beat past the model's segments")
  endtask

  task automatic drive_aw();
    if (!aw_has) begin
      if (aw_script.size() != 0) begin
        aw_cur = aw_script.pop_front();
        aw_has = 1'b1;
      end else if (mode != MODE_IDLE && aw_budget > 0 && chance(pct_aw)) begin
        aw_cur = rnd_burst(mode == MODE_LINE);
        aw_has = 1'b1;
      end
    end
    awvalid <= aw_has;
    awid <= ID_W'(aw_cur.id);
    awaddr <= aw_cur.addr;
    awlen <= LEN_W'(aw_cur.len);
    awsize <= 3'(aw_cur.size);
    awburst <= 2'(aw_cur.btype);
    awuser <= aw_cur.user;
  endtask

  task automatic drive_ar();
    if (!ar_has) begin
      if (ar_script.size() != 0) begin
        ar_cur = ar_script.pop_front();
        ar_has = 1'b1;
      end else if (mode == MODE_RANDOM && ar_budget > 0 && chance(pct_ar)) begin
        ar_cur = rnd_burst(1'b0);
        ar_has = 1'b1;
      end
    end
    arvalid <= ar_has;
    arid <= ID_W'(ar_cur.id);
    araddr <= ar_cur.addr;
    arlen <= LEN_W'(ar_cur.len);
    arsize <= 3'(ar_cur.size);
    arburst <= 2'(ar_cur.btype);
  endtask

  // one cycle of the model: handshakes seen at this edge, then the next inputs
  always @(posedge clk) begin
    bit progress;
    cycle++;
    progress = 1'b0;

    // a reset in this cycle does not take back a segment presented at the last edge
    check_wseg_due();

    if (!rst_n) begin
      // the cycle in which rst_n falls is not yet a reset cycle
      if (in_reset) begin
        check_reset_outputs();
      end
      in_reset = 1'b1;
      model_reset();
      drive_idle();
      last_progress = cycle;
    end else begin
      in_reset = 1'b0;
      // the cycle in which rst_n rises is still a reset cycle
      if (release_cycle) begin
        release_cycle = 1'b0;
      end else if (first_after_reset) begin
        first_after_reset = 1'b0;
        first_aw_checks++;
        if (!awvalid || !awready || !arvalid || !arready) begin
          `TB_ERR("aw or ar not accepted in the first cycle after reset")
        end
      end

      // chains and burst entries exhausted
      if (awvalid && id_open[awid].size() == 0 && open_ids() >= NCHAIN) begin
        chain_wait++;
        if (awready) `TB_ERR("aw of a new id accepted with every chain in use")
      end
      if (awvalid && open_bursts() >= NUM_BURST) begin
        btab_wait++;
        if (awready) `TB_ERR("aw accepted with the burst table full")
      end
      if (berr_ev && !(bvalid && bready)) `TB_ERR("berr event without a b handshake")
      check_stalls();
      check_last_beat();

      // handshakes, oldest stage first
      if (bvalid && bready) begin
        on_b();
        progress = 1'b1;
      end
      if (rline_valid && rline_ready) begin
        on_rline();
        progress = 1'b1;
      end
      if (post_valid) begin
        on_post();
        progress = 1'b1;
      end
      if (commit_valid) begin
        on_commit();
        progress = 1'b1;
      end
      if (wseg_valid && wseg_ready) begin
        on_wseg();
        progress = 1'b1;
        if (meas_on != 0) meas_wsegs++;
      end
      if (wvalid && wready) begin
        on_w();
        progress = 1'b1;
      end else if (wslot_take) begin
        `TB_ERR("slot taken without a w beat")
      end
      if (meas_on != 0) begin
        meas_cycles++;
        if (alloc_valid && alloc_ready) begin
          meas_allocs++;
          if (meas_gap && carry_first(alloc_ptr)) meas_carry++;
        end else begin
          meas_bubbles++;
        end
        meas_gap = !(alloc_valid && alloc_ready);
      end
      if (alloc_valid && alloc_ready) begin
        on_alloc();
        progress = 1'b1;
      end
      if (awvalid && awready) begin
        on_aw();
        progress = 1'b1;
      end
      if (rvalid && rready) begin
        on_r();
        progress = 1'b1;
      end
      if (rdat_valid && rdat_ready) begin
        if (rdat_poison) rerr_exp++;
        void'(line_q.pop_front());
        progress = 1'b1;
      end
      if (rerr_ev) rerr_seen++;
      if (arvalid && arready) begin
        on_ar();
        progress = 1'b1;
      end
      if (progress) last_progress = cycle;

      // next inputs
      drive_aw();
      drive_ar();
      drive_w();
      bready <= chance(pct_b);
      rready <= chance(pct_r);
      alloc_ready <= trk_free.size() != 0 && chance(pct_alloc);
      if (trk_free.size() != 0) begin
        alloc_idx <= TW'(trk_random ? trk_free[rnd()%trk_free.size()] : trk_free[0]);
      end
      wslot_vld <= slot_free.size() != 0 && chance(pct_slot);
      if (slot_free.size() != 0) wslot_idx <= SLOT_W'(slot_free[rnd()%slot_free.size()]);
      wseg_ready  <= chance(pct_wseg);
      rline_ready <= chance(pct_rline);
      if (pick_event(commit_q, commit_seg)) begin
        commit_valid <= 1'b1;
        commit_burst <= BURST_W'(wb[ws[commit_seg].burst].dut_idx);
      end else begin
        commit_valid <= 1'b0;
      end
      if (pick_event(post_q, post_seg)) begin
        post_valid <= 1'b1;
        post_burst <= BURST_W'(wb[ws[post_seg].burst].dut_idx);
      end else begin
        post_valid <= 1'b0;
      end
      if (!(rdat_valid && !rdat_ready)) begin
        if (line_q.size() != 0 && line_q[0].ready_at <= cycle) begin
          rdat_valid <= 1'b1;
          rr[line_q[0].run].presented = 1'b1;
          rdat_data   <= rr[line_q[0].run].data;
          rdat_poison <= rr[line_q[0].run].poison;
        end else begin
          rdat_valid <= 1'b0;
        end
      end
    end

    // reset requests
    if (rst_left > 0) begin
      rst_n <= 1'b0;
      rst_left--;
      drive_idle();
    end else begin
      rst_n <= 1'b1;
      if (!rst_n) begin
        // first cycle after reset carries an aw and an ar
        resets++;
        aw_cur = rnd_burst(1'b0);
        ar_cur = rnd_burst(1'b0);
        aw_has = 1'b1;
        ar_has = 1'b1;
        awvalid <= 1'b1;
        awid <= ID_W'(aw_cur.id);
        awaddr <= aw_cur.addr;
        awlen <= LEN_W'(aw_cur.len);
        awsize <= 3'(aw_cur.size);
        awburst <= 2'(aw_cur.btype);
        awuser <= aw_cur.user;
        arvalid <= 1'b1;
        arid <= ID_W'(ar_cur.id);
        araddr <= ar_cur.addr;
        arlen <= LEN_W'(ar_cur.len);
        arsize <= 3'(ar_cur.size);
        arburst <= 2'(ar_cur.btype);
        first_after_reset = 1'b1;
        release_cycle = 1'b1;
      end
    end

    if (pending() && cycle - last_progress > WATCHDOG) begin
      $fatal(1, "cycle %0d: no progress for %0d cycles (aw %0d alloc %0d/%0d wseg %0d r %0d/%0d)",
             cycle, WATCHDOG, wb.size(), alloc_ptr, ws.size(), wseg_ptr, r_run, rr.size());
    end
    if (cycle > MAX_CYCLES) $fatal(1, "cycle limit reached");
  end

  // control
  task automatic knobs_random();
    pct_aw = 40;
    pct_w = 70;
    pct_b = 60;
    pct_ar = 10;
    pct_r = 60;
    pct_alloc = 60;
    pct_slot = 80;
    pct_wseg = 60;
    pct_rline = 60;
    pct_poison = 2;
    pct_rpoison = 5;
    commit_dly = 40;
    post_dly = 20;
    line_dly = 30;
    trk_random = 1'b1;
    id_lo = 0;
    id_hi = 7;
  endtask

  task automatic knobs_fast();
    pct_aw = 100;
    pct_w = 100;
    pct_b = 100;
    pct_ar = 0;
    pct_r = 100;
    pct_alloc = 100;
    pct_slot = 100;
    pct_wseg = 100;
    pct_rline = 100;
    pct_poison = 0;
    pct_rpoison = 0;
    commit_dly = 2;
    post_dly = 2;
    line_dly = 2;
    trk_random = 1'b0;
    id_lo = 0;
    id_hi = 15;
  endtask

  task automatic set_windows();
    for (int w = 0; w < NUM_WIN; w++) begin
      logic [LADDR_W-1:0] base;
      base = LADDR_W'(region[rnd()%4] >> 6) + LADDR_W'(rnd() % 1024);
      win[w].en = chance(70);
      win[w].core = CORE_W'(rnd());
      win[w].base = base;
      win[w].limit = base + LADDR_W'(rnd() % 512);
    end
    stash_en = chance(80);
  endtask

  task automatic wait_drain();
    while (pending()) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    if (rerr_seen != rerr_exp) begin
      `TB_ERR($sformatf("%0d read error events for %0d poisoned lines", rerr_seen, rerr_exp))
    end
  endtask

  task automatic run_random(int bursts, int reads);
    @(negedge clk);
    knobs_random();
    aw_budget = bursts;
    ar_budget = reads;
    mode = MODE_RANDOM;
    while (aw_budget > 0 || ar_budget > 0) @(negedge clk);
    mode = MODE_IDLE;
    wait_drain();
  endtask

  // every legal WRAP, every size, FIXED and INCR edges
  task automatic run_sweep();
    awreq_t q;
    int lens[4];
    lens = '{1, 3, 7, 15};
    @(negedge clk);
    knobs_random();
    mode = MODE_IDLE;
    for (int size = 0; size <= 6; size++) begin
      for (int l = 0; l < 4; l++) begin
        for (int rep = 0; rep < 3; rep++) begin
          q.id = urange(0, 7);
          q.user = 8'(rnd());
          q.hold = 1'b0;
          q.size = size;
          q.len = lens[l];
          q.btype = int'(BURST_WRAP);
          q.addr = (region[rnd()%4] + 64'(rnd() % 8192)) & ~((64'(1) << size) - 1);
          aw_script.push_back(q);
          if (rep == 0) ar_script.push_back(q);
        end
      end
      q.btype = int'(BURST_FIXED);
      q.len   = urange(1, 7);
      q.addr  = region[0] + 64'(rnd() % 4096);
      aw_script.push_back(q);
      ar_script.push_back(q);
      q.btype = int'(BURST_INCR);
      q.len   = 255;
      q.addr  = {region[1][63:12], 12'hfc0} + 64'(urange(0, 63));
      aw_script.push_back(q);
      ar_script.push_back(q);
    end
    wait_drain();
  endtask

  // a new id waits while every chain is in use, any aw while every burst entry is
  task automatic run_exhaust();
    awreq_t q;
    int chain_start;
    int btab_start;
    int first;
    @(negedge clk);
    knobs_random();
    pct_b = 0;
    mode = MODE_IDLE;
    chain_start = chain_wait;
    first = wb.size();
    for (int i = 0; i < NCHAIN + 5; i++) begin
      // an id that holds a chain goes on while the chains are full
      q.id = (i == NCHAIN) ? 20 : 20 + i - int'(i > NCHAIN);
      q.user = 8'(rnd());
      q.hold = 1'b0;
      q.size = 6;
      q.len = 0;
      q.btype = int'(BURST_INCR);
      q.addr = region[2] + 64'(i * 64);
      aw_script.push_back(q);
    end
    for (int t = 0; t < 20000 && wb.size() - first < NCHAIN; t++) @(negedge clk);
    repeat (50) @(negedge clk);
    if (wb.size() - first != NCHAIN + 1) begin
      `TB_ERR($sformatf("%0d of %0d bursts taken with every chain in use", wb.size() - first,
                        NCHAIN + 1))
    end
    for (int t = 0; t < 20000 && chain_wait - chain_start < 100; t++) @(negedge clk);
    if (chain_wait - chain_start < 100) begin
      `TB_ERR($sformatf("aw of a new id waited %0d cycles on chains", chain_wait - chain_start))
    end
    pct_b = 60;
    wait_drain();

    pct_b = 0;
    btab_start = btab_wait;
    for (int i = 0; i < NUM_BURST + 6; i++) begin
      q.id   = i % 2;
      q.user = 8'(rnd());
      q.len  = urange(0, 3);
      q.addr = region[2] + 64'(i * 256);
      aw_script.push_back(q);
    end
    for (int t = 0; t < 20000 && btab_wait - btab_start < 100; t++) @(negedge clk);
    if (btab_wait - btab_start < 100) begin
      `TB_ERR($sformatf("aw waited %0d cycles on a full burst table", btab_wait - btab_start))
    end
    pct_b = 60;
    wait_drain();
  endtask

  // a read waits for earlier same-id writes only
  task automatic run_read_order();
    awreq_t q;
    int n;
    @(negedge clk);
    knobs_random();
    mode = MODE_IDLE;
    q.id = 5;
    q.user = 8'(rnd());
    q.hold = 1'b0;
    q.size = 6;
    q.len = 3;
    q.btype = int'(BURST_INCR);
    q.addr = region[3];
    aw_script.push_back(q);
    n = wb.size();
    while (wb.size() == n) @(negedge clk);
    ar_script.push_back(q);
    while (ar_script.size() != 0 || ar_has) @(negedge clk);
    held_ar = rb.size() - 1;
    hold_until = cycle + 3000;
    q.hold = 1'b1;
    q.addr = region[3] + 64'h1000;
    aw_script.push_back(q);
    wait_drain();
    if (!rb[held_ar].started || rb[held_ar].start_cycle >= hold_until) begin
      `TB_ERR("read waited for a later write of its id")
    end
  endtask

  // full-line bursts back to back
  task automatic run_line_rate();
    int bursts;
    bursts = 400;
    @(negedge clk);
    knobs_fast();
    aw_budget = bursts;
    mode = MODE_LINE;
    meas_cycles = 0;
    meas_allocs = 0;
    meas_wsegs = 0;
    meas_bubbles = 0;
    meas_carry = 0;
    meas_gap = 1'b0;
    while (aw_budget > bursts - 40) @(negedge clk);
    meas_on = 1;
    while (aw_budget > 40) @(negedge clk);
    meas_on = 0;
    mode = MODE_IDLE;
    wait_drain();
    meas_seen = 1'b1;
    if (verbose) begin
      $display(
          "line rate: %0d cycles, %0d segments allocated, %0d written, %0d bubbles, %0d of them before a carry",
          meas_cycles, meas_allocs, meas_wsegs, meas_bubbles, meas_carry);
    end
    // the one cycle allowed is the one before the first segment of a burst that carries past
    // its first line's 256 KiB boundary
    if (NTRK >= 64 && (meas_bubbles != meas_carry || meas_wsegs < meas_cycles - meas_carry - 2))
    begin
      `TB_ERR($sformatf(
                  "line rate: %0d bubbles (%0d before a carry) in %0d cycles, %0d segment writes",
                  meas_bubbles, meas_carry, meas_cycles, meas_wsegs))
    end
  endtask

  task automatic run_reset();
    @(negedge clk);
    knobs_random();
    aw_budget = 200;
    ar_budget = 40;
    mode = MODE_RANDOM;
    for (int i = 0; i < 3; i++) begin
      repeat (urange(100, 600)) @(negedge clk);
      // a one-cycle reset first, then longer ones
      rst_left = (i == 0) ? 1 : urange(2, 4);
      while (rst_left != 0 || !rst_n) @(negedge clk);
      aw_budget = 100;
      ar_budget = 20;
    end
    while (aw_budget > 0 || ar_budget > 0) @(negedge clk);
    mode = MODE_IDLE;
    wait_drain();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    rng = 32'h9e37_79b9 ^ (unsigned'(seed) * 32'h85eb_ca6b);
    if (rng == 0) rng = 1;
    for (int i = 0; i < 4; i++) begin
      region[i] = {rnd64()} & ~64'hffff;
    end
    region[3] = 64'hffff_ffff_fff0_0000;
    errors = 0;
    cycle = 0;
    mode = MODE_IDLE;
    aw_budget = 0;
    ar_budget = 0;
    hold_until = 0;
    knobs_random();
    set_windows();
    model_reset();
    drive_idle();
    awid = '0;
    arid = '0;
    rst_left = 5;
    rst_n = 1'b0;
    while (rst_left != 0 || !rst_n) @(negedge clk);

    run_random(300, 60);
    run_sweep();
    run_exhaust();
    run_read_order();
    set_windows();
    run_random(300, 60);
    run_line_rate();
    run_reset();
    set_windows();
    run_random(200, 40);

    if (first_aw_checks != resets) `TB_ERR("first cycle after reset not checked")
    if (!meas_seen) `TB_ERR("line rate not measured")
    if (last_waits < LAST_WAIT_MIN || last_follows < LAST_FOLLOW_MIN) begin
      `TB_ERR($sformatf(
                  "last beats: %0d cycles waiting on a held segment write, %0d taken behind a segment write, want %0d and %0d",
                  last_waits, last_follows, LAST_WAIT_MIN, LAST_FOLLOW_MIN))
    end
    if (verbose) begin
      $display("bursts %0d segments %0d reads %0d lines %0d wrap segs %0d fixed segs %0d",
               wb.size(), ws.size(), rb.size(), rr.size(), wrap_segs, fixed_segs);
      $display("4k crossings %0d narrow read beats %0d chain waits %0d btab waits %0d", cross_4k,
               narrow_rbeats, chain_wait, btab_wait);
      $display("last beats waiting on a held segment write %0d, taken behind a segment write %0d",
               last_waits, last_follows);
    end
    if (errors != 0) $fatal(1, "TEST FAILED seed=%0d errors=%0d", seed, errors);
    $display("TEST PASSED seed=%0d", seed);
    $finish;
  end

endmodule
