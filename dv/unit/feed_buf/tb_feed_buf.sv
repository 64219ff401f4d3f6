module tb_feed_buf;
  import bnt_feed_pkg::*;

  localparam int STALL_LIMIT = 3000;
  localparam int SETTLE_CYCLES = 200;
  localparam int DRAIN_LIMIT = 20000;
  localparam int RANDOM_SEGMENTS = 12;
  localparam int SEGMENT_CYCLES = 4000;
  localparam int MAX_CYCLES = 200000;
  localparam int RATE_PREFILL = 200;
  localparam int RATE_WINDOW = 2000;
  localparam int PACED_PREFILL = 440;
  localparam int PACED_WINDOW = 700;
  localparam int ALONE_WINDOW = 400;
  localparam int RATE_SLACK = 4;
  localparam int TOP_UP_CELLS = 100;
  localparam int NO_FORCE = -1;
  localparam int ALT_START = -2;
  localparam int PHASE_WINDOW = 1200;
  localparam int HOLD_ALL = 1 << 20;
  // wire bytes of a frame beyond its payload cells: headers, FCS, preamble and gap
  localparam int FRAME_EXTRA_BYTES = 62 + 24 + 1 - CELL_BYTES;
  localparam real WIRE_CYCLES_PER_BYTE = 0.034;

  // who holds a written cell
  localparam int HAND_KEPT = 0;
  localparam int HAND_READER = 1;
  localparam int HAND_WALKER = 2;

  // clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ports
  logic rsv_valid[NUM_LINE];
  logic rsv_sub[NUM_LINE];
  logic [SUB_RSV_W-1:0] rsv_first[NUM_LINE];
  logic [SUB_RSV_W-1:0] rsv_second[NUM_LINE];
  logic [SUB_CNT_W-1:0] avail[NUM_LINE][NUM_SUB];
  logic ret_valid[NUM_LINE];
  logic [SUB_RSV_W-1:0] ret_cells[NUM_LINE][NUM_SUB];
  logic wr_valid[NUM_LINE];
  logic wr_sub[NUM_LINE];
  logic wr_first[NUM_LINE];
  logic [DATA_W-1:0] wr_data[NUM_LINE];
  logic [CELL_W-1:0] wr_cell[NUM_LINE];
  logic free_valid[NUM_LINE];
  logic free_ready[NUM_LINE];
  free_t free_pkt[NUM_LINE];
  logic pkt_valid;
  logic pkt_ready;
  line_e pkt_line;
  free_t pkt;
  logic cell_valid;
  logic cell_ready;
  logic [DATA_W-1:0] cell_data;
  logic cell_last;
  logic [CELL_W:0] free_cells[NUM_LINE];

  bnt_feed_buf dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rsv_valid (rsv_valid),
      .i_rsv_sub   (rsv_sub),
      .i_rsv_first (rsv_first),
      .i_rsv_second(rsv_second),
      .o_avail     (avail),
      .i_ret_valid (ret_valid),
      .i_ret_cells (ret_cells),
      .i_wr_valid  (wr_valid),
      .i_wr_sub    (wr_sub),
      .i_wr_first  (wr_first),
      .i_wr_data   (wr_data),
      .o_wr_cell   (wr_cell),
      .i_free_valid(free_valid),
      .o_free_ready(free_ready),
      .i_free      (free_pkt),
      .i_pkt_valid (pkt_valid),
      .o_pkt_ready (pkt_ready),
      .i_pkt_line  (pkt_line),
      .i_pkt       (pkt),
      .o_cell_valid(cell_valid),
      .i_cell_ready(cell_ready),
      .o_cell_data (cell_data),
      .o_cell_last (cell_last),
      .o_free_cells(free_cells)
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

  function automatic logic [DATA_W-1:0] rnd_cell();
    logic [DATA_W-1:0] v;
    for (int i = 0; i < DATA_W / 32; i++) begin
      v[32*i+:32] = rnd();
    end
    return v;
  endfunction

  // a packet as written, with the cells that the buffer gave it
  class packet;
    int id;
    int line;
    int target;
    bit drop;
    int cells[$];
    logic [DATA_W-1:0] data[$];
  endclass

  // a frame of a line: its reservation and its writes
  class frame;
    packet pkt;
    int start;
    int rsv[NUM_SUB];
    int used[NUM_SUB];
    int rsv_cycle;
  endclass

  class give_back;
    int due;
    int cells[NUM_SUB];
  endclass

  // line drivers
  frame cur[NUM_LINE];
  frame nxt[NUM_LINE];
  give_back ret_q[NUM_LINE][$];
  packet wr_pkt[NUM_LINE];
  int gap_left[NUM_LINE];
  int next_start[NUM_LINE];
  int next_id;

  // sequencer and output stand-ins
  packet held[NUM_LINE][$];
  packet read_q[$];
  packet free_q[NUM_LINE][$];
  packet exp_pkt[$];
  int exp_n[$];
  bit pkt_hold;
  bit free_hold[NUM_LINE];

  // reference state of every cell
  int owner[NUM_LINE][BANK_CELLS];
  int hand[NUM_LINE][BANK_CELLS];
  int alloc_m[NUM_LINE][NUM_SUB];
  int handed_m[NUM_LINE][NUM_SUB];
  int rsvd_m[NUM_LINE][NUM_SUB];
  int free_lo_prev[NUM_LINE];
  int free_hi_prev[NUM_LINE];

  // knobs
  bit line_on[NUM_LINE];
  bit paced[NUM_LINE];
  int force_start[NUM_LINE];
  int last_start[NUM_LINE];
  int fwd_pct[NUM_LINE];
  int hold_target[NUM_LINE];
  int release_pct;
  int wr_pct;
  int gap_max;
  int same_pct;
  int cut_pct;
  int k_min;
  bit even_cells;
  int k_max;
  int ready_pct;
  int pkt_pct;
  int free_pct;

  // statistics and checks
  int cycle;
  int errors;
  int seed;
  bit verbose;
  int refused[NUM_LINE];
  int refused_total;
  int written_pkts;
  int read_pkts;
  int walked_pkts;
  int read_cells;
  int resets;
  int last_cell_cycle;
  bit in_window;
  int win_writes[NUM_LINE];
  int win_reads;
  int win_events;
  int prev_wr_cycle[NUM_LINE];
  int prev_wr_sub[NUM_LINE];
  int prev_wr_phase;
  int prev_rd_sub;
  int cov_same_sub;
  int cov_same_cycle;
  int cov_two_frees;
  int cov_read_blocked;
  int blocked_run;
  int pkt_first_cycle;
  int pkt_wait_max;
  int blocked_max;
  int cov_prefetch_low;
  int cov_return;
  int cov_empty_free;

  `define TB_ERR(msg) \
    begin \
      errors++; \
      $error("cycle %0d: %s", cycle, msg); \
      if (errors > 20) $fatal(1, "TEST FAILED seed=%0d: too many errors", seed); \
    end

  // reference model
  task automatic model_reset();
    for (int l = 0; l < NUM_LINE; l++) begin
      for (int c = 0; c < BANK_CELLS; c++) begin
        owner[l][c] = -1;
        hand[l][c]  = HAND_KEPT;
      end
      for (int s = 0; s < NUM_SUB; s++) begin
        alloc_m[l][s]  = 0;
        handed_m[l][s] = 0;
        rsvd_m[l][s]   = 0;
      end
      free_lo_prev[l] = BANK_CELLS;
      free_hi_prev[l] = BANK_CELLS;
      cur[l] = null;
      nxt[l] = null;
      ret_q[l].delete();
      wr_pkt[l] = null;
      held[l].delete();
      free_q[l].delete();
      free_hold[l] = 0;
      gap_left[l] = 0;
      next_start[l] = 0;
      prev_wr_cycle[l] = -2;
      prev_wr_sub[l] = 0;
      last_start[l] = 0;
    end
    read_q.delete();
    exp_pkt.delete();
    exp_n.delete();
    pkt_hold = 0;
    prev_wr_phase = 0;
    prev_rd_sub = -1;
  endtask

  // cells handed for freeing are free once the buffer is idle
  task automatic model_settle();
    for (int l = 0; l < NUM_LINE; l++) begin
      for (int c = 0; c < BANK_CELLS; c++) begin
        if (owner[l][c] >= 0 && hand[l][c] != HAND_KEPT) begin
          handed_m[l][c>>SUB_IDX_W]--;
          owner[l][c] = -1;
          hand[l][c]  = HAND_KEPT;
        end
      end
    end
  endtask

  function automatic int bank_alloc(int l);
    int n;
    n = 0;
    for (int s = 0; s < NUM_SUB; s++) n += alloc_m[l][s];
    return n;
  endfunction

  function automatic int bank_handed(int l);
    int n;
    n = 0;
    for (int s = 0; s < NUM_SUB; s++) n += handed_m[l][s];
    return n;
  endfunction

  // availability and free cells against the model, before this cycle's events
  task automatic check_counts();
    for (int l = 0; l < NUM_LINE; l++) begin
      int lo;
      int hi;
      for (int s = 0; s < NUM_SUB; s++) begin
        lo = SUB_CELLS - alloc_m[l][s] - handed_m[l][s] - rsvd_m[l][s];
        hi = SUB_CELLS - alloc_m[l][s] - rsvd_m[l][s];
        if (int'(avail[l][s]) < lo || int'(avail[l][s]) > hi)
          `TB_ERR($sformatf(
                  "line %0d sub %0d avail %0d, expected %0d to %0d", l, s, avail[l][s], lo, hi))
      end
      // the free count is one cycle later than the availability
      if (int'(free_cells[l]) < free_lo_prev[l] || int'(free_cells[l]) > free_hi_prev[l])
        `TB_ERR($sformatf(
                "line %0d free cells %0d, expected %0d to %0d",
                l,
                free_cells[l],
                free_lo_prev[l],
                free_hi_prev[l]
                ))
      free_lo_prev[l] = BANK_CELLS - bank_alloc(l) - bank_handed(l);
      free_hi_prev[l] = BANK_CELLS - bank_alloc(l);
    end
  endtask

  task automatic hand_over(packet p, int how);
    foreach (p.cells[n]) begin
      int c;
      int s;
      c = p.cells[n];
      s = c >> SUB_IDX_W;
      if (owner[p.line][c] != p.id || hand[p.line][c] != HAND_KEPT) begin
        `TB_ERR($sformatf("packet %0d cell %0d no longer its own", p.id, c))
      end else begin
        alloc_m[p.line][s]--;
        handed_m[p.line][s]++;
        hand[p.line][c] = how;
      end
    end
  endtask

  task automatic packet_done(packet p);
    if (p.drop) begin
      free_q[p.line].push_back(p);
    end else begin
      held[p.line].push_back(p);
    end
  endtask

  // events of the cycle, sampled at the edge
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      for (int l = 0; l < NUM_LINE; l++) begin
        free_lo_prev[l] = BANK_CELLS;
        free_hi_prev[l] = BANK_CELLS;
      end
    end else begin
      check_counts();

      for (int l = 0; l < NUM_LINE; l++) begin
        // reservations, as rx makes them
        if (rsv_valid[l]) begin
          int start;
          start = int'(rsv_sub[l]);
          if (int'(rsv_first[l]) > int'(avail[l][start]) ||
              int'(rsv_second[l]) > int'(avail[l][1-start]))
            `TB_ERR("testbench reserved more than available")
          rsvd_m[l][start] += int'(rsv_first[l]);
          rsvd_m[l][1-start] += int'(rsv_second[l]);
        end

        // cell writes and the cells given for them
        if (wr_valid[l]) begin
          int c;
          int s;
          packet p;
          c = int'(wr_cell[l]);
          s = c >> SUB_IDX_W;
          p = wr_pkt[l];
          if (s != int'(wr_sub[l]))
            `TB_ERR($sformatf("line %0d cell %0d not in sub %0d", l, c, wr_sub[l]))
          if (owner[l][c] >= 0 && hand[l][c] == HAND_KEPT)
            `TB_ERR($sformatf("line %0d cell %0d given while packet %0d holds it", l, c, owner[l][c]
                    ))
          if (owner[l][c] >= 0) begin
            handed_m[l][s]--;
          end
          owner[l][c] = p.id;
          hand[l][c]  = HAND_KEPT;
          alloc_m[l][s]++;
          rsvd_m[l][s]--;
          if (rsvd_m[l][s] < 0) `TB_ERR("testbench wrote without a reservation")
          p.cells.push_back(c);
          p.data.push_back(wr_data[l]);
          if (p.cells.size() == p.target) packet_done(p);
          if (prev_wr_cycle[l] == cycle - 1 && prev_wr_sub[l] == s) cov_same_sub++;
          // the phase of a line's writes moves where the sub-bank does not follow the cycle
          if (in_window) begin
            win_writes[l]++;
            if (l == int'(LINE_A) && ((s ^ cycle) & 1) != prev_wr_phase) win_events++;
          end
          if (l == int'(LINE_A)) prev_wr_phase = (s ^ cycle) & 1;
          prev_wr_cycle[l] = cycle;
          prev_wr_sub[l]   = s;
        end

        // returns
        if (ret_valid[l]) begin
          for (int s = 0; s < NUM_SUB; s++) begin
            rsvd_m[l][s] -= int'(ret_cells[l][s]);
            if (rsvd_m[l][s] < 0) `TB_ERR("testbench returned more than reserved")
          end
        end

        // packets to the walker
        if (free_valid[l] && free_ready[l]) begin
          packet p;
          p = free_q[l].pop_front();
          hand_over(p, HAND_WALKER);
          free_hold[l] = 0;
          walked_pkts++;
          if (p.cells.size() == 0) cov_empty_free++;
        end
      end

      // packets to the reader
      if (pkt_valid && pkt_ready) begin
        packet p;
        p = read_q.pop_front();
        hand_over(p, HAND_READER);
        foreach (p.cells[n]) begin
          exp_pkt.push_back(p);
          exp_n.push_back(n);
        end
        pkt_hold = 0;
        read_pkts++;
      end

      // cells out of the reader
      if (cell_valid && cell_ready) begin
        if (exp_pkt.size() == 0) begin
          `TB_ERR("cell out with no packet read")
        end else begin
          packet p;
          int n;
          int c;
          int s;
          p = exp_pkt.pop_front();
          n = exp_n.pop_front();
          c = p.cells[n];
          s = c >> SUB_IDX_W;
          if (cell_data !== p.data[n])
            `TB_ERR($sformatf(
                    "packet %0d cell %0d (%0d of line %0d) data differs", p.id, n, c, p.line))
          if (cell_last !== (n == p.cells.size() - 1))
            `TB_ERR($sformatf("packet %0d cell %0d last %0b", p.id, n, cell_last))
          if (owner[p.line][c] == p.id && hand[p.line][c] == HAND_READER) begin
            owner[p.line][c] = -1;
            hand[p.line][c]  = HAND_KEPT;
            handed_m[p.line][s]--;
          end
          read_cells++;
          // a packet read with cell_ready high waits at most one cycle a cell
          if (n == 0) pkt_first_cycle = cycle;
          if (in_window && ready_pct == 100 && n == p.cells.size() - 1 && n > 0) begin
            if (cycle - pkt_first_cycle - n > pkt_wait_max)
              pkt_wait_max = cycle - pkt_first_cycle - n;
            if (cycle - pkt_first_cycle > 2 * n)
              `TB_ERR($sformatf(
                      "packet %0d of %0d cells read over %0d cycles",
                      p.id,
                      n + 1,
                      cycle - pkt_first_cycle + 1
                      ))
          end
          // the reader's phase moves where two cells in a row share a sub-bank
          if (in_window) begin
            win_reads++;
            if (prev_rd_sub == s) win_events++;
          end
          prev_rd_sub = s;
        end
        last_cell_cycle = cycle;
      end
      if (exp_pkt.size() != 0 && cycle - last_cell_cycle > STALL_LIMIT)
        $fatal(1, "cycle %0d: reader made no progress for %0d cycles", cycle, STALL_LIMIT);
      if (exp_pkt.size() == 0) last_cell_cycle = cycle;
    end
  end

  // internal events that the run must reach
  for (genvar l = 0; l < NUM_LINE; l++) begin : g_cov_line
    for (genvar s = 0; s < NUM_SUB; s++) begin : g_cov_sub
      always @(posedge clk) begin
        if (rst_n) begin
          if (dut.g_bank[l].u_bank.g_sub[s].u_pool.i_read_free_valid &&
              dut.g_bank[l].u_bank.g_sub[s].u_pool.i_walk_free_valid)
            cov_two_frees++;
          if (dut.g_bank[l].u_bank.g_sub[s].u_pool.i_take &&
              dut.g_bank[l].u_bank.g_sub[s].u_pool.prefetch_cnt_r == 1)
            cov_prefetch_low++;
        end
      end
    end
  end

  // the longest wait of the reader on a sub-bank port in a window
  always @(posedge clk) begin
    if (rst_n && dut.cur_valid_r && dut.credit && !dut.rd_go) begin
      cov_read_blocked++;
      if (in_window) begin
        blocked_run++;
        if (blocked_run > blocked_max) blocked_max = blocked_run;
      end
    end else begin
      blocked_run = 0;
    end
  end

  // stimulus
  task automatic drive_idle();
    for (int l = 0; l < NUM_LINE; l++) begin
      rsv_valid[l] = 0;
      rsv_sub[l] = 1'(rnd());
      rsv_first[l] = SUB_RSV_W'(rnd());
      rsv_second[l] = SUB_RSV_W'(rnd());
      ret_valid[l] = 0;
      for (int s = 0; s < NUM_SUB; s++) ret_cells[l][s] = SUB_RSV_W'(rnd());
      wr_valid[l] = 0;
      wr_sub[l] = 1'(rnd());
      wr_first[l] = 1'(rnd());
      wr_data[l] = '0;
      free_valid[l] = 0;
      free_pkt[l] = free_t'(rnd());
    end
    pkt_valid = 0;
    pkt_line = line_e'(rnd());
    pkt = free_t'(rnd());
    cell_ready = 0;
  endtask

  function automatic int frame_cycles(int k);
    return int'($ceil(real'(CELL_BYTES * k + FRAME_EXTRA_BYTES) * WIRE_CYCLES_PER_BYTE));
  endfunction

  // admission of the next frame of a line, on the availability that rx sees
  task automatic try_admit(int l);
    int   k;
    int   start;
    int   first;
    int   second;
    frame f;
    if (paced[l] && cycle < next_start[l]) return;
    k = urange(k_min, k_max);
    if (even_cells && k % 2 == 1) k++;
    first  = (k + 1) / 2;
    second = k / 2;
    if (force_start[l] == ALT_START) begin
      start = 1 - last_start[l];
    end else if (force_start[l] != NO_FORCE) begin
      start = force_start[l];
    end else if (avail[l][0] != avail[l][1]) begin
      start = (avail[l][1] > avail[l][0]) ? 1 : 0;
    end else begin
      start = urange(0, 1);
    end
    if (int'(avail[l][start]) < first || int'(avail[l][1-start]) < second) begin
      refused[l]++;
      gap_left[l] = urange(0, 3);
      return;
    end
    f = new();
    f.pkt = new();
    f.pkt.id = next_id++;
    f.pkt.line = l;
    f.pkt.target = k;
    f.pkt.drop = 0;
    if (k > 0 && chance(cut_pct)) begin
      f.pkt.target = urange(0, k - 1);
      f.pkt.drop   = 1;
    end
    f.start = start;
    last_start[l] = start;
    f.rsv[start] = first;
    f.rsv[1-start] = second;
    f.used[0] = 0;
    f.used[1] = 0;
    f.rsv_cycle = cycle;
    nxt[l] = f;
    rsv_valid[l] = 1;
    rsv_sub[l] = 1'(start);
    rsv_first[l] = SUB_RSV_W'(first);
    rsv_second[l] = SUB_RSV_W'(second);
    if (paced[l]) next_start[l] = cycle + frame_cycles(k);
    gap_left[l] = urange(0, gap_max);
  endtask

  task automatic finish_frame(int l);
    give_back g;
    frame f;
    f = cur[l];
    g = new();
    g.due = cycle + (chance(50) ? 0 : urange(1, 3));
    for (int s = 0; s < NUM_SUB; s++) g.cells[s] = f.rsv[s] - f.used[s];
    if (g.cells[0] != 0 || g.cells[1] != 0) cov_return++;
    ret_q[l].push_back(g);
    if (f.pkt.target == 0 && f.pkt.drop) packet_done(f.pkt);
    cur[l] = null;
    written_pkts++;
  endtask

  task automatic drive_line(int l);
    frame f;
    // returns, one a cycle
    if (ret_q[l].size() != 0 && ret_q[l][0].due <= cycle) begin
      give_back g;
      g = ret_q[l].pop_front();
      ret_valid[l] = 1;
      for (int s = 0; s < NUM_SUB; s++) ret_cells[l][s] = SUB_RSV_W'(g.cells[s]);
    end

    // the next frame is admitted while the one before is still written
    if (line_on[l] && nxt[l] == null) begin
      if (gap_left[l] > 0) begin
        gap_left[l]--;
      end else begin
        try_admit(l);
      end
    end

    if (cur[l] == null && nxt[l] != null) begin
      if (nxt[l].rsv_cycle != cycle || chance(same_pct)) begin
        if (nxt[l].rsv_cycle == cycle && nxt[l].pkt.target != 0) cov_same_cycle++;
        cur[l] = nxt[l];
        nxt[l] = null;
      end
    end

    f = cur[l];
    if (f == null) return;
    if (f.pkt.target == 0) begin
      finish_frame(l);
    end else if (chance(wr_pct)) begin
      int n;
      int s;
      n = f.used[0] + f.used[1];
      s = (n % 2 == 0) ? f.start : 1 - f.start;
      wr_valid[l] = 1;
      wr_sub[l] = 1'(s);
      wr_first[l] = (n == 0);
      wr_data[l] = rnd_cell();
      wr_pkt[l] = f.pkt;
      f.used[s]++;
      if (n + 1 == f.pkt.target) finish_frame(l);
    end
  endtask

  task automatic drive_seq();
    for (int l = 0; l < NUM_LINE; l++) begin
      // release of a held packet, in any order
      if (held[l].size() != 0 && (held[l].size() > hold_target[l] || chance(release_pct))) begin
        int i;
        packet p;
        i = urange(0, held[l].size() - 1);
        p = held[l][i];
        held[l].delete(i);
        if (chance(fwd_pct[l])) begin
          read_q.push_back(p);
        end else begin
          free_q[l].push_back(p);
        end
      end
      if (!free_hold[l] && free_q[l].size() != 0 && chance(free_pct)) free_hold[l] = 1;
      free_valid[l] = free_hold[l];
      if (free_hold[l]) begin
        packet p;
        p = free_q[l][0];
        free_pkt[l].cells = NCELL_W'(p.cells.size());
        free_pkt[l].first_cell = (p.cells.size() != 0) ? CELL_W'(p.cells[0]) : CELL_W'(p.id);
      end
    end
    if (!pkt_hold && read_q.size() != 0 && chance(pkt_pct)) pkt_hold = 1;
    pkt_valid = pkt_hold;
    if (pkt_hold) begin
      pkt_line = line_e'(read_q[0].line);
      pkt.first_cell = CELL_W'(read_q[0].cells[0]);
      pkt.cells = NCELL_W'(read_q[0].cells.size());
    end
    cell_ready = chance(ready_pct);
  endtask

  task automatic drive_cycle();
    drive_idle();
    for (int l = 0; l < NUM_LINE; l++) drive_line(l);
    drive_seq();
  endtask

  // one stimulus process, so that the drivers are compiled once
  int run_left;
  int window_left;

  always @(negedge clk) begin
    if (run_left > 0) begin
      in_window = window_left > 0;
      if (window_left > 0) window_left--;
      drive_cycle();
      run_left--;
      if (cycle > MAX_CYCLES) $fatal(1, "TEST FAILED seed=%0d: cycle limit", seed);
    end
  end

  task automatic run(int n);
    run_left = n;
    wait (run_left == 0);
  endtask

  // a window of n cycles, and one more for its last events
  task automatic run_window(int n);
    window_left = n;
    run(n + 1);
  endtask

  task automatic random_knobs();
    wr_pct = chance(30) ? 100 : urange(40, 100);
    gap_max = chance(40) ? 0 : urange(1, 12);
    same_pct = urange(0, 60);
    cut_pct = urange(0, 25);
    k_min = chance(20) ? 0 : 1;
    k_max = chance(25) ? urange(1, 4) : MAX_CELLS;
    ready_pct = chance(30) ? 100 : urange(20, 100);
    pkt_pct = urange(30, 100);
    free_pct = urange(30, 100);
    release_pct = urange(5, 60);
    for (int l = 0; l < NUM_LINE; l++) begin
      line_on[l] = !chance(10);
      paced[l] = 0;
      force_start[l] = chance(10) ? urange(0, 1) : NO_FORCE;
      fwd_pct[l] = urange(0, 100);
      hold_target[l] = chance(30) ? urange(40, 200) : urange(0, 20);
    end
  endtask

  function automatic bit lines_quiet();
    for (int l = 0; l < NUM_LINE; l++) begin
      if (cur[l] != null || nxt[l] != null || ret_q[l].size() != 0) return 0;
    end
    return 1;
  endfunction

  function automatic bit all_done();
    if (!lines_quiet() || read_q.size() != 0 || exp_pkt.size() != 0 || pkt_hold) return 0;
    for (int l = 0; l < NUM_LINE; l++) begin
      if (held[l].size() != 0 || free_q[l].size() != 0 || free_hold[l]) return 0;
    end
    return 1;
  endfunction

  task automatic stop_lines();
    int n;
    for (int l = 0; l < NUM_LINE; l++) line_on[l] = 0;
    n = 0;
    while (!lines_quiet()) begin
      run(1);
      if (++n > DRAIN_LIMIT) $fatal(1, "TEST FAILED seed=%0d: lines did not stop", seed);
    end
  endtask

  // every packet read or freed, then every cell must be free again
  task automatic drain(string what);
    int n;
    stop_lines();
    for (int l = 0; l < NUM_LINE; l++) hold_target[l] = 0;
    release_pct = 100;
    n = 0;
    while (!all_done()) begin
      run(1);
      if (++n > DRAIN_LIMIT) $fatal(1, "TEST FAILED seed=%0d: %s did not drain", seed, what);
    end
    run(SETTLE_CYCLES);
    model_settle();
    run(2);
    for (int l = 0; l < NUM_LINE; l++) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        if (int'(avail[l][s]) != SUB_CELLS)
          `TB_ERR($sformatf("%s: line %0d sub %0d avail %0d when idle", what, l, s, avail[l][s]))
      end
      if (int'(free_cells[l]) != BANK_CELLS)
        `TB_ERR($sformatf("%s: line %0d free cells %0d when idle", what, l, free_cells[l]))
    end
  endtask

  task automatic do_reset(int n);
    rst_n = 0;
    drive_idle();
    repeat (n) @(negedge clk);
    model_reset();
    rst_n = 1;
    resets++;
  endtask

  // traffic for the rate windows
  task automatic rate_knobs();
    wr_pct = 100;
    gap_max = 0;
    same_pct = 100;
    cut_pct = 0;
    k_min = 1;
    k_max = MAX_CELLS;
    ready_pct = 100;
    pkt_pct = 100;
    free_pct = 100;
    release_pct = 0;
    for (int l = 0; l < NUM_LINE; l++) begin
      line_on[l] = 0;
      paced[l] = 0;
      force_start[l] = NO_FORCE;
      hold_target[l] = HOLD_ALL;
    end
    fwd_pct[LINE_A] = 100;
    fwd_pct[LINE_B] = 0;
  endtask

  // packets of line A held until the window opens
  task automatic prefill(int cells);
    rate_knobs();
    line_on[LINE_A] = 1;
    while (bank_alloc(int'(LINE_A)) < cells) run(1);
    stop_lines();
  endtask

  task automatic open_window();
    while (held[LINE_A].size() != 0) read_q.push_back(held[LINE_A].pop_front());
    hold_target[LINE_A] = 0;
    hold_target[LINE_B] = 0;
    release_pct = 100;
    for (int l = 0; l < NUM_LINE; l++) begin
      win_writes[l] = 0;
      refused[l] = 0;
      gap_left[l] = 0;
    end
    win_reads = 0;
    win_events = 0;
    prev_rd_sub = -1;
    blocked_run = 0;
    blocked_max = 0;
    pkt_wait_max = 0;
  endtask

  // sub-bank 0 full while sub-bank 1 has cells, the design review's row FR2
  task automatic sub_full_case();
    int refused_before;
    rate_knobs();
    refused[LINE_A] = 0;
    k_min = 1;
    k_max = 1;
    force_start[LINE_A] = 0;
    line_on[LINE_A] = 1;
    while (refused[LINE_A] == 0) run(1);
    stop_lines();
    run(2);
    if (alloc_m[LINE_A][0] != SUB_CELLS || int'(avail[LINE_A][0]) != 0 ||
        int'(avail[LINE_A][1]) != SUB_CELLS)
      `TB_ERR($sformatf(
              "sub-bank 0 full: %0d cells held, avail %0d and %0d",
              alloc_m[LINE_A][0],
              avail[LINE_A][0],
              avail[LINE_A][1]
              ))

    // a frame that needs a cell of sub-bank 0 is not admitted
    refused_before = refused[LINE_A];
    k_min = 2;
    k_max = 3;
    force_start[LINE_A] = 1;
    line_on[LINE_A] = 1;
    run(20);
    line_on[LINE_A] = 0;
    if (nxt[LINE_A] != null || cur[LINE_A] != null || refused[LINE_A] == refused_before)
      `TB_ERR("frame needing a full sub-bank admitted")

    // one-cell frames still fit in sub-bank 1
    k_min = 1;
    k_max = 1;
    line_on[LINE_A] = 1;
    while (alloc_m[LINE_A][1] < TOP_UP_CELLS) run(1);
    stop_lines();
    if (alloc_m[LINE_A][0] != SUB_CELLS || alloc_m[LINE_A][1] < TOP_UP_CELLS)
      `TB_ERR($sformatf(
              "%0d and %0d cells held after topping up sub-bank 1",
              alloc_m[LINE_A][0],
              alloc_m[LINE_A][1]
              ))

    // every held packet read back unchanged
    fwd_pct[LINE_A] = 100;
    ready_pct = 70;
    drain("sub-bank 0 full case");
  endtask

  initial begin
    real write_rate[NUM_LINE];
    real read_rate;
    real paced_rate;
    real alone_rate;
    int rate_lost;
    int rate_events;
    int rate_wait;
    real phase_rate;
    int phase_lost;
    int phase_events;
    int phase_wait;
    int rate_pkt_wait;
    int phase_pkt_wait;
    int paced_lost;
    int paced_events;
    int alone_lost;
    int reset_segment;
    int reset_at;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    rng = 32'h9e37_79b9 ^ (unsigned'(seed) * 32'h85eb_ca6b);
    if (rng == 0) rng = 1;
    errors = 0;
    cycle = 0;
    next_id = 0;
    resets = 0;
    in_window = 0;
    even_cells = 0;
    pkt_first_cycle = 0;
    pkt_wait_max = 0;
    blocked_run = 0;
    blocked_max = 0;
    run_left = 0;
    window_left = 0;
    last_cell_cycle = 0;
    refused_total = 0;
    written_pkts = 0;
    read_pkts = 0;
    walked_pkts = 0;
    read_cells = 0;
    cov_same_sub = 0;
    cov_same_cycle = 0;
    cov_two_frees = 0;
    cov_read_blocked = 0;
    cov_prefetch_low = 0;
    cov_return = 0;
    cov_empty_free = 0;
    for (int l = 0; l < NUM_LINE; l++) refused[l] = 0;
    model_reset();
    rst_n = 0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1;

    // random traffic, with a reset in the middle of one segment
    reset_segment = RANDOM_SEGMENTS / 2;
    reset_at = urange(SEGMENT_CYCLES / 4, 3 * SEGMENT_CYCLES / 4);
    for (int seg = 0; seg < RANDOM_SEGMENTS; seg++) begin
      random_knobs();
      if (seg == reset_segment) begin
        run(reset_at);
        do_reset(urange(1, 3));
        run(SEGMENT_CYCLES - reset_at);
      end else begin
        run(SEGMENT_CYCLES);
      end
      for (int l = 0; l < NUM_LINE; l++) refused_total += refused[l];
      if (seg % 3 == 2) drain($sformatf("segment %0d", seg));
    end
    drain("random traffic");

    sub_full_case();

    // both lines writing a cell every cycle, the reader on bank A meanwhile
    prefill(RATE_PREFILL);
    open_window();
    line_on[LINE_A] = 1;
    line_on[LINE_B] = 1;
    run_window(RATE_WINDOW);
    for (int l = 0; l < NUM_LINE; l++) begin
      write_rate[l] = real'(win_writes[l]) / real'(RATE_WINDOW);
      if (win_writes[l] != RATE_WINDOW || refused[l] != 0)
        `TB_ERR($sformatf("line %0d wrote %0d cells in %0d cycles", l, win_writes[l], RATE_WINDOW))
    end
    read_rate   = real'(win_reads) / real'(RATE_WINDOW);
    rate_lost   = RATE_WINDOW - win_reads;
    rate_events = win_events;
    if (exp_pkt.size() == 0 || rate_lost > rate_events + RATE_SLACK)
      `TB_ERR($sformatf("reader lost %0d cycles for %0d phase changes", rate_lost, rate_events))
    rate_wait = blocked_max;
    rate_pkt_wait = pkt_wait_max;
    drain("line-rate window");

    // Both lines write every cycle, and line A starts each frame on the sub-bank where its last
    // frame ended, so that the write phase moves at every frame. The reader keeps one cell a
    // cycle, less its first read.
    prefill(RATE_PREFILL);
    open_window();
    k_min = 2;
    k_max = MAX_CELLS - 1;
    even_cells = 1;
    force_start[LINE_A] = ALT_START;
    line_on[LINE_A] = 1;
    line_on[LINE_B] = 1;
    run_window(PHASE_WINDOW);
    phase_rate = real'(win_reads) / real'(PHASE_WINDOW);
    phase_lost = PHASE_WINDOW - win_reads;
    phase_events = win_events;
    phase_wait = blocked_max;
    phase_pkt_wait = pkt_wait_max;
    if (win_writes[LINE_A] != PHASE_WINDOW || phase_events < PHASE_WINDOW / MAX_CELLS ||
        exp_pkt.size() == 0 || phase_lost > RATE_SLACK)
      `TB_ERR($sformatf(
              "reader lost %0d cycles for %0d phase changes, %0d cells written",
              phase_lost,
              phase_events,
              win_writes[LINE_A]
              ))
    even_cells = 0;
    drain("phase window");

    // line A at the input contract, the reader on bank A
    prefill(PACED_PREFILL);
    open_window();
    paced[LINE_A] = 1;
    next_start[LINE_A] = cycle;
    line_on[LINE_A] = 1;
    run_window(PACED_WINDOW);
    paced_rate   = real'(win_reads) / real'(PACED_WINDOW);
    paced_lost   = PACED_WINDOW - win_reads;
    paced_events = win_events;
    if (exp_pkt.size() == 0 || paced_lost > paced_events + RATE_SLACK)
      `TB_ERR($sformatf(
              "reader lost %0d cycles for %0d phase changes at the input contract",
              paced_lost,
              paced_events
              ))
    drain("input-contract window");

    // the reader alone
    prefill(PACED_PREFILL);
    open_window();
    run_window(ALONE_WINDOW);
    alone_rate = real'(win_reads) / real'(ALONE_WINDOW);
    alone_lost = ALONE_WINDOW - win_reads;
    if (exp_pkt.size() == 0 || alone_lost > RATE_SLACK)
      `TB_ERR($sformatf("reader alone read %0d cells in %0d cycles", win_reads, ALONE_WINDOW))
    drain("reader window");

    $display("rates: lines A and B write %0.3f and %0.3f cells/cycle over %0d cycles",
             write_rate[0], write_rate[1], RATE_WINDOW);
    $display(
        "rates: reader on bank A meanwhile %0.3f cells/cycle, %0d cycles lost at %0d phase changes",
        read_rate, rate_lost, rate_events);
    $display(
        "rates: reader through a phase change at every frame %0.3f cells/cycle, %0d lost at %0d",
        phase_rate, phase_lost, phase_events);
    $display("rates: longest wait of the reader for a write, %0d cycles at line rate, %0d by phase",
             rate_wait, phase_wait);
    $display("rates: most cycles lost within one packet read, %0d at line rate, %0d by phase",
             rate_pkt_wait, phase_pkt_wait);
    $display(
        "rates: reader on bank A at the input contract %0.3f cells/cycle, %0d lost at %0d changes",
        paced_rate, paced_lost, paced_events);
    $display("rates: reader alone %0.3f cells/cycle, %0d cycles lost to the first read",
             alone_rate, alone_lost);
    if (verbose) begin
      $display("packets: %0d frames, %0d read, %0d freed by walking, %0d cells read, %0d refused",
               written_pkts, read_pkts, walked_pkts, read_cells, refused_total);
      $display("events: same sub-bank twice %0d, reserve and write %0d, two frees %0d",
               cov_same_sub, cov_same_cycle, cov_two_frees);
      $display("events: read blocked %0d, prefetch at one %0d, returns %0d, empty frees %0d",
               cov_read_blocked, cov_prefetch_low, cov_return, cov_empty_free);
    end
    if (resets != 1) `TB_ERR("reset in traffic not run")
    if (read_pkts < 1000 || walked_pkts < 1000) `TB_ERR("too few packets")
    if (cov_same_sub == 0) `TB_ERR("no sub-bank written twice in a row")
    if (cov_same_cycle == 0) `TB_ERR("no write in the cycle of its reservation")
    if (cov_two_frees == 0) `TB_ERR("no read and walk frees in one sub-bank and cycle")
    if (cov_read_blocked == 0) `TB_ERR("no read held by a queued write")
    if (cov_prefetch_low == 0) `TB_ERR("no allocation with one prefetched cell")
    if (cov_return == 0) `TB_ERR("no return of reserved cells")
    if (cov_empty_free == 0) `TB_ERR("no free of a packet without cells")
    if (errors != 0) $fatal(1, "TEST FAILED seed=%0d errors=%0d", seed, errors);
    $display("TEST PASSED seed=%0d", seed);
    $finish;
  end

endmodule
