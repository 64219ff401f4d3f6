module tb_feed_seq;
  import bnt_feed_pkg::*;

  localparam int CYCLE_NS = 10;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int POOL_IDS = BANK_CELLS;
  localparam int MAX_CELLS_TB = 4;
  localparam int SETTLE_CYCLES = bnt_feed_seq_pkg::VIEW_SETTLE;
  localparam int QUIET_LIMIT = 4000;
  localparam int TIMER_SLACK = 300;
  localparam logic [SEQ_W-1:0] SEQ_MAX = '1;

  // clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #(CYCLE_NS / 2) clk = ~clk;

  // dut ports
  global_cfg_t                  global_cfg;
  ch_cfg_t                      ch_cfg     [  NUM_CH];
  logic                         arr_valid  [NUM_LINE];
  logic                         arr_ready  [NUM_LINE];
  arrival_t                     arr        [NUM_LINE];
  ch_view_t                     ch_view    [  NUM_CH];
  ch_status_t                   ch_status  [  NUM_CH];
  logic                         free_valid [NUM_LINE];
  logic                         free_ready [NUM_LINE];
  free_t                        free_pkt   [NUM_LINE];
  logic                         rec_valid;
  logic                         rec_ready;
  record_t                      rec;
  logic                         req_valid;
  logic                         req_ready;
  retx_req_t                    req;
  logic        [  LINE_CNT-1:0] cnt_ev     [NUM_LINE];
  logic        [GLOBAL_CNT-1:0] gcnt_ev;
  logic                         drained;
  logic        [HOLD_CNT_W-1:0] hold_free  [NUM_LINE];

  bnt_feed_seq u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_global    (global_cfg),
      .i_ch_cfg    (ch_cfg),
      .i_arr_valid (arr_valid),
      .o_arr_ready (arr_ready),
      .i_arr       (arr),
      .o_ch_view   (ch_view),
      .o_ch_status (ch_status),
      .o_free_valid(free_valid),
      .i_free_ready(free_ready),
      .o_free      (free_pkt),
      .o_rec_valid (rec_valid),
      .i_rec_ready (rec_ready),
      .o_rec       (rec),
      .o_req_valid (req_valid),
      .i_req_ready (req_ready),
      .o_req       (req),
      .o_cnt_ev    (cnt_ev),
      .o_gcnt_ev   (gcnt_ev),
      .o_drained   (drained),
      .o_hold_free (hold_free)
  );

  // arrivals on their way to the sequencer

  typedef struct {
    arrival_t arr;
    int       gen;
    int       due;
  } item_t;

  item_t    sched       [NUM_LINE][       $];
  item_t    fifo        [NUM_LINE][       $];
  logic     id_used     [NUM_LINE][POOL_IDS];
  arrival_t id_arr      [NUM_LINE][POOL_IDS];
  int       id_free     [NUM_LINE][       $];
  int       admit_drops;
  logic     admit_wait;

  // packets of the scenarios, put on their line at the next cycle
  typedef struct {
    int               line;
    int               ch;
    arr_kind_e        kind;
    logic [SEQ_W-1:0] seq;
    int               count;
    logic             retx;
  } send_t;

  send_t send_q[$];
  logic other_session;

  // model of the channels, from the specification

  typedef struct {
    logic [SEQ_W-1:0]     seq;
    logic [SEQ_W-1:0]     seq_end;
    logic [MSG_CNT_W-1:0] count;
    logic [PAY_W-1:0]     pay;
    logic [CELL_W-1:0]    first;
    logic [NCELL_W-1:0]   cells;
  } mdesc_t;

  mode_e                     m_mode          [  NUM_CH];
  logic      [    SEQ_W-1:0] m_e             [  NUM_CH];
  logic      [    SEQ_W-1:0] m_l             [  NUM_CH] [NUM_LINE];
  logic                      m_end_valid     [  NUM_CH];
  logic      [    SEQ_W-1:0] m_end_seq       [  NUM_CH];
  int                        m_retry         [  NUM_CH];
  int                        m_held          [  NUM_CH];
  logic      [SESSION_W-1:0] m_session       [  NUM_CH];
  logic                      m_learned       [  NUM_CH];
  logic                      m_pending       [  NUM_CH];
  mdesc_t                    m_list          [  NUM_CH] [NUM_LINE] [$];
  logic                      m_timer_on      [  NUM_CH];
  int                        m_timer_start   [  NUM_CH];
  int                        m_timer_window  [  NUM_CH];
  int                        m_settle        [  NUM_CH];
  logic      [ NUM_LINE-1:0] m_quiet         [  NUM_CH];
  int                        m_gen           [  NUM_CH];
  int                        m_desc_used     [NUM_LINE];
  int                        m_armed_at      [  NUM_CH];
  int                        m_off_since     [  NUM_CH];

  // expected outputs
  record_t                   exp_rec         [  NUM_CH] [       $];
  free_t                     exp_free        [NUM_LINE] [       $];
  retx_req_t                 exp_req         [  NUM_CH] [       $];
  logic      [ LINE_CNT-1:0] exp_cnt         [NUM_LINE];
  logic                      exp_drained;
  logic                      exp_timeout;
  logic      [ LINE_CNT-1:0] ev_cnt          [NUM_LINE];
  logic                      ev_drained;
  logic                      ev_timeout;
  int                        ev_counts;

  // records as they left, for the tiling check
  logic      [    SEQ_W-1:0] tile_next       [  NUM_CH];
  logic                      tile_on         [  NUM_CH];
  logic                      tile_ended      [  NUM_CH];

  // traffic
  logic                      pub_on          [  NUM_CH];
  logic      [    SEQ_W-1:0] pub_next        [  NUM_CH];
  logic      [SESSION_W-1:0] pub_session     [  NUM_CH];
  int                        pub_delay       [  NUM_CH] [NUM_LINE];
  int                        pub_last_due    [  NUM_CH] [NUM_LINE];
  int                        pub_loss_pct;
  int                        pub_both_pct;
  int                        pub_rate_pct;
  int                        pub_hb_pct;
  int                        pub_max_count;
  int                        pub_drop_pct;
  logic                      pub_end         [  NUM_CH];
  int                        srv_delay;
  int                        srv_loss_pct;
  logic                      srv_silent;

  // run state
  int                        seed;
  logic                      trace;
  int                        errors;
  int                        cycle;
  int                        rec_pct;
  int                        free_pct;
  int                        req_pct;
  logic                      stall_rec;

  // situations seen
  int                        n_rec_data;
  int                        n_rec_gap;
  int                        n_rec_end;
  int                        n_req;
  int                        n_filled;
  int                        n_retx_fwd;
  int                        n_gap_retries;
  int                        n_gap_noretx;
  int                        n_gap_limit;
  int                        n_drain;
  int                        n_drained;
  int                        n_ovf_hold;
  int                        n_err_session;
  int                        n_end_held;
  int                        n_end_empty;
  int                        n_pending_hold;
  int                        n_same_pop;
  int                        n_same_push;
  int                        n_same_cross;
  int                        n_reexam_fwd;
  int                        n_reexam_dup;
  int                        n_learn;
  int                        n_arm_lower;
  int                        n_timeout;
  int                        n_stall;
  int                        n_no_room_taken;
  int                        n_held_hazard;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= 5) $fatal(1, "TEST FAILED seed=%0d errors=%0d", seed, errors);
  endtask

  // model helpers

  function automatic logic running(int c);
    return (m_mode[c] == MODE_RUN) || (m_mode[c] == MODE_WAIT) || (m_mode[c] == MODE_RECOVER);
  endfunction

  function automatic logic past(int c, int x);
    return m_l[c][x] > m_e[c];
  endfunction

  function automatic logic lists_empty(int c);
    return (m_list[c][0].size() == 0) && (m_list[c][1].size() == 0);
  endfunction

  function automatic logic [SEQ_W-1:0] gap_end(int c);
    logic [SEQ_W-1:0] g;
    logic [SEQ_W-1:0] v;
    g = SEQ_MAX;
    for (int x = 0; x < NUM_LINE; x++) begin
      if (past(c, x)) begin
        v = (m_list[c][x].size() != 0) ? m_list[c][x][0].seq : m_l[c][x];
        if (v < g) g = v;
      end
    end
    return g;
  endfunction

  function automatic logic [SEQ_W-1:0] max_seq(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  task automatic count_ev(int line, line_cnt_e k);
    if (ev_counts != 0) fail("model gives one event two counts");
    ev_counts++;
    ev_cnt[line][k] = 1'b1;
  endtask

  task automatic free_cells(int line, logic [CELL_W-1:0] first, logic [NCELL_W-1:0] cells);
    free_t f;
    if (cells == '0) return;
    f.first_cell = first;
    f.cells = cells;
    exp_free[line].push_back(f);
  endtask

  task automatic free_arr(int line, arrival_t a);
    free_cells(line, a.first_cell, a.cells);
  endtask

  task automatic timer_start(int c, logic timeout);
    m_timer_on[c] = 1'b1;
    m_timer_start[c] = cycle;
    m_timer_window[c] = timeout ? int'(global_cfg.retx_timeout) : int'(global_cfg.skew_window);
  endtask

  task automatic timer_stop(int c);
    m_timer_on[c] = 1'b0;
  endtask

  task automatic rec_data(int c, int line, logic retx, logic [SEQ_W-1:0] s,
                          logic [MSG_CNT_W-1:0] count, logic [PAY_W-1:0] pay,
                          logic [CELL_W-1:0] first, logic [NCELL_W-1:0] cells);
    record_t r;
    r = '0;
    r.rtype = REC_DATA;
    r.ch = CH_W'(c);
    r.src = rec_src_e'({retx, line[0]});
    r.session = m_session[c];
    r.seq = s;
    r.count = count;
    r.skip = MSG_CNT_W'(m_e[c] - s);
    r.pay_bytes = pay;
    r.first_cell = first;
    r.cells = cells;
    exp_rec[c].push_back(r);
    count_ev(line, CNT_RECORD);
  endtask

  task automatic rec_gap(int c, logic [SEQ_W-1:0] g);
    record_t r;
    if (g <= m_e[c]) fail($sformatf("model: gap decision with G %0d <= E %0d", g, m_e[c]));
    r = '0;
    r.rtype = REC_GAP;
    r.ch = CH_W'(c);
    r.session = m_session[c];
    r.seq = m_e[c];
    r.lost_seq = m_e[c];
    r.lost_count = g - m_e[c];
    exp_rec[c].push_back(r);
  endtask

  task automatic rec_end(int c);
    record_t r;
    r = '0;
    r.rtype = REC_END;
    r.ch = CH_W'(c);
    r.session = m_session[c];
    r.seq = m_end_seq[c];
    exp_rec[c].push_back(r);
    if (lists_empty(c)) n_end_empty++;
    else n_end_held++;
  endtask

  task automatic request(int c, logic [SEQ_W-1:0] g);
    retx_req_t q;
    logic [SEQ_W-1:0] most;
    if (g <= m_e[c]) fail($sformatf("model: request with G %0d <= E %0d", g, m_e[c]));
    most = (global_cfg.retx_max_count == '0) ? SEQ_W'(1) : SEQ_W'(global_cfg.retx_max_count);
    q.ch = CH_W'(c);
    q.session = m_session[c];
    q.seq = m_e[c];
    q.count = MSG_CNT_W'(((g - m_e[c]) > most) ? most : (g - m_e[c]));
    exp_req[c].push_back(q);
  endtask

  task automatic pop_head(int c, int x);
    mdesc_t d;
    d = m_list[c][x].pop_front();
    m_held[c] -= int'(d.cells);
    m_desc_used[x]--;
  endtask

  // settings as the decide stage saw them, and the state of the previous cycle
  ch_cfg_t                cfg_d         [  NUM_CH];
  int                     m_settle_prev [  NUM_CH];
  logic    [NUM_LINE-1:0] m_quiet_prev  [  NUM_CH];
  logic                   m_settle_write[  NUM_CH];
  logic                   m_quiet_clear [  NUM_CH];
  int                     id_gen        [NUM_LINE] [POOL_IDS];
  logic                   m_off         [  NUM_CH];
  logic                   m_off_prev    [  NUM_CH];
  mode_e                  m_mode_start  [  NUM_CH];
  logic                   m_turned_off  [  NUM_CH];
  int                     prev_cycle;
  int                     prev_ch;
  int                     prev_src;
  logic                   prev_pushed;
  logic                   ev_pushed;

  // E has moved: every gap decision at the new E, and the session's end, are left to a
  // re-examination
  task automatic advanced(int c, logic from_pending);
    m_retry[c] = 0;
    timer_start(c, m_mode[c] == MODE_RECOVER);
    if (from_pending || !lists_empty(c) || past(c, 0) || past(c, 1) || m_end_valid[c]) begin
      m_pending[c] = 1'b1;
    end else begin
      m_mode[c] = MODE_RUN;
      timer_stop(c);
    end
  endtask

  task automatic report_gap(int c);
    logic [SEQ_W-1:0] g;
    if (m_pending[c])
      fail($sformatf("model: gap decision on ch %0d with a pending re-examination", c));
    g = gap_end(c);
    rec_gap(c, g);
    m_e[c] = g;
    m_retry[c] = 0;
    m_mode[c] = MODE_WAIT;
    m_pending[c] = 1'b1;
    timer_start(c, 1'b0);
  endtask

  task automatic gap_rules(int c);
    logic pa;
    logic pb;
    if (!running(c) || m_pending[c]) return;
    pa = past(c, 0);
    pb = past(c, 1);
    if (!pa && !pb) begin
      m_mode[c]  = MODE_RUN;
      m_retry[c] = 0;
      timer_stop(c);
    end else if (m_held[c] > int'(cfg_d[c].hold_limit)) begin
      n_gap_limit++;
      report_gap(c);
    end else if (pa && pb && m_mode[c] != MODE_RECOVER && !cfg_d[c].retx_en) begin
      n_gap_noretx++;
      report_gap(c);
    end else if (m_mode[c] == MODE_RECOVER) begin
      // the request stays outstanding
    end else if (pa && pb) begin
      request(c, gap_end(c));
      m_mode[c]  = MODE_RECOVER;
      m_retry[c] = 0;
      timer_start(c, 1'b1);
    end else begin
      if (m_mode[c] != MODE_WAIT) timer_start(c, 1'b0);
      m_mode[c] = MODE_WAIT;
    end
  endtask

  task automatic arm(int c);
    if (!cfg_d[c].learn && m_armed_at[c] != 0 && cfg_d[c].start < m_e[c]) n_arm_lower++;
    m_mode[c] = cfg_d[c].learn ? MODE_ARMED : MODE_RUN;
    m_e[c] = cfg_d[c].start;
    m_l[c][0] = cfg_d[c].start;
    m_l[c][1] = cfg_d[c].start;
    m_session[c] = cfg_d[c].session;
    m_learned[c] = 1'b0;
    m_end_valid[c] = 1'b0;
    m_end_seq[c] = '0;
    m_retry[c] = 0;
    m_pending[c] = 1'b0;
    m_armed_at[c] = cycle;
    timer_stop(c);
    m_settle_write[c] = 1'b1;
    tile_on[c] = !cfg_d[c].learn;
    tile_ended[c] = 1'b0;
    tile_next[c] = cfg_d[c].start;
  endtask

  task automatic turn_off(int c);
    m_mode[c] = MODE_OFF;
    m_pending[c] = 1'b0;
    m_end_valid[c] = 1'b0;
    m_end_seq[c] = '0;
    m_retry[c] = 0;
    timer_stop(c);
    m_settle_write[c] = 1'b1;
    m_quiet_clear[c]  = 1'b1;
    m_gen[c]++;
    m_turned_off[c] = 1'b1;
    m_off_since[c] = cycle;
    tile_on[c] = 1'b0;
  endtask

  task automatic model_arrival(int line, arrival_t a);
    int c;
    c = int'(a.ch);
    if (a.cells == '0 && id_used[line][a.first_cell]) release_id(line, int'(a.first_cell));
    if (a.kind == ARR_DROP) begin
      free_arr(line, a);
      return;
    end
    if (!cfg_d[c].enable || m_off_prev[c] || m_mode[c] == MODE_OFF) begin
      free_arr(line, a);
      count_ev(line, CNT_DRAIN);
      n_drain++;
      return;
    end
    if (id_gen[line][a.first_cell] != m_gen[c])
      fail($sformatf("ch %0d arrival from before the channel was turned off", c));
    if (m_mode[c] == MODE_ENDED) begin
      free_arr(line, a);
      count_ev(line, (a.kind == ARR_DATA) ? CNT_DUPLICATE : CNT_CONTROL);
      return;
    end
    if (m_mode[c] == MODE_ARMED) begin
      if (a.retx) begin
        free_arr(line, a);
        count_ev(line, (a.kind == ARR_DATA) ? CNT_DUPLICATE : CNT_CONTROL);
        return;
      end
      n_learn++;
      m_session[c] = a.session;
      m_learned[c] = 1'b1;
      m_e[c] = a.seq;
      m_l[c][0] = a.seq;
      m_l[c][1] = a.seq;
      m_mode[c] = MODE_RUN;
      m_settle_write[c] = 1'b1;
      tile_on[c] = 1'b1;
      tile_ended[c] = 1'b0;
      tile_next[c] = a.seq;
    end
    if (a.session != m_session[c]) begin
      free_arr(line, a);
      count_ev(line, CNT_ERR_SESSION);
      n_err_session++;
      return;
    end
    if (a.retx) begin
      if (a.kind != ARR_DATA) begin
        free_arr(line, a);
        count_ev(line, CNT_CONTROL);
      end else if (a.seq <= m_e[c] && m_e[c] < a.seq_end) begin
        rec_data(c, line, 1'b1, a.seq, a.count, a.pay_bytes, a.first_cell, a.cells);
        n_retx_fwd++;
        m_e[c] = a.seq_end;
        advanced(c, 1'b0);
      end else begin
        free_arr(line, a);
        count_ev(line, CNT_DUPLICATE);
      end
      return;
    end
    case (a.kind)
      ARR_HEARTBEAT: begin
        m_l[c][line] = max_seq(m_l[c][line], a.seq);
        free_arr(line, a);
        count_ev(line, CNT_CONTROL);
        gap_rules(c);
      end
      ARR_END: begin
        m_l[c][line]   = max_seq(m_l[c][line], a.seq);
        m_end_valid[c] = 1'b1;
        m_end_seq[c]   = a.seq;
        free_arr(line, a);
        count_ev(line, CNT_CONTROL);
        if (m_e[c] >= a.seq) begin
          rec_end(c);
          m_retry[c] = 0;
          m_mode[c]  = MODE_ENDED;
          timer_stop(c);
          m_pending[c] = !lists_empty(c);
        end else begin
          gap_rules(c);
        end
      end
      default: begin
        m_l[c][line] = max_seq(m_l[c][line], a.seq_end);
        if (a.seq_end <= m_e[c]) begin
          free_arr(line, a);
          count_ev(line, CNT_DUPLICATE);
        end else if (a.seq <= m_e[c]) begin
          if (m_mode[c] == MODE_WAIT) n_filled++;
          rec_data(c, line, 1'b0, a.seq, a.count, a.pay_bytes, a.first_cell, a.cells);
          m_e[c] = a.seq_end;
          advanced(c, 1'b0);
        end else begin
          if (m_desc_used[line] < HOLD_DEPTH) begin
            mdesc_t d;
            d.seq = a.seq;
            d.seq_end = a.seq_end;
            d.count = a.count;
            d.pay = a.pay_bytes;
            d.first = a.first_cell;
            d.cells = a.cells;
            m_list[c][line].push_back(d);
            m_held[c] += int'(a.cells);
            m_desc_used[line]++;
            ev_pushed = 1'b1;
            if (m_pending[c]) n_pending_hold++;
          end else begin
            free_arr(line, a);
            count_ev(line, CNT_OVF_HOLD);
            n_ovf_hold++;
          end
          gap_rules(c);
        end
      end
    endcase
  endtask

  // one head a service event
  task automatic reexamine(int c);
    int x;
    mdesc_t d;
    if (m_end_valid[c] && m_e[c] >= m_end_seq[c]) begin
      rec_end(c);
      m_mode[c] = MODE_ENDED;
      m_retry[c] = 0;
      m_pending[c] = !lists_empty(c);
      timer_stop(c);
      return;
    end
    x = -1;
    for (int y = 0; y < NUM_LINE; y++) begin
      if (x < 0 && m_list[c][y].size() != 0 && m_list[c][y][0].seq <= m_e[c]) x = y;
    end
    if (x < 0) begin
      m_pending[c] = 1'b0;
      gap_rules(c);
      return;
    end
    d = m_list[c][x][0];
    if (d.seq_end <= m_e[c]) begin
      pop_head(c, x);
      free_cells(x, d.first, d.cells);
      count_ev(x, CNT_DUPLICATE);
      n_reexam_dup++;
    end else begin
      rec_data(c, x, 1'b0, d.seq, d.count, d.pay, d.first, d.cells);
      pop_head(c, x);
      m_e[c] = d.seq_end;
      n_reexam_fwd++;
      advanced(c, 1'b1);
    end
  endtask

  task automatic model_service(int c);
    logic settled;
    logic quiet;
    int x;
    mdesc_t d;
    settled = (m_settle_prev[c] == 0) && (m_settle[c] == 0);
    quiet   = (&m_quiet_prev[c]) && (&m_quiet[c]);
    if ((!cfg_d[c].enable || m_off_prev[c]) && m_mode[c] != MODE_OFF) begin
      turn_off(c);
    end else if (m_mode[c] == MODE_OFF && !lists_empty(c)) begin
      x = (m_list[c][0].size() != 0) ? 0 : 1;
      d = m_list[c][x][0];
      pop_head(c, x);
      free_cells(x, d.first, d.cells);
      count_ev(x, CNT_DRAIN);
      n_drain++;
      if (lists_empty(c)) begin
        ev_drained = 1'b1;
        n_drained++;
      end
    end else if (m_mode[c] == MODE_OFF && cfg_d[c].enable && settled && quiet) begin
      arm(c);
    end else if (m_mode[c] == MODE_ENDED && !lists_empty(c)) begin
      x = (m_list[c][0].size() != 0) ? 0 : 1;
      d = m_list[c][x][0];
      pop_head(c, x);
      free_cells(x, d.first, d.cells);
      count_ev(x, CNT_DUPLICATE);
    end else if (m_pending[c] && running(c)) begin
      reexamine(c);
    end else begin
      m_pending[c] = 1'b0;
    end
  endtask

  task automatic model_timer(int c);
    logic [SEQ_W-1:0] g;
    if (!(cfg_d[c].enable && !m_off_prev[c] &&
          (m_mode[c] == MODE_WAIT || m_mode[c] == MODE_RECOVER) &&
          !m_pending[c] && m_timer_on[c] &&
          (cycle - m_timer_start[c] >= m_timer_window[c] + 2)))
      return;
    g = gap_end(c);
    if (m_mode[c] == MODE_WAIT) begin
      if (cfg_d[c].retx_en) begin
        request(c, g);
        m_mode[c]  = MODE_RECOVER;
        m_retry[c] = 0;
        timer_start(c, 1'b1);
      end else begin
        n_gap_noretx++;
        report_gap(c);
      end
    end else begin
      ev_timeout = 1'b1;
      n_timeout++;
      if (cfg_d[c].retx_en && m_retry[c] < int'(global_cfg.retx_retries)) begin
        m_retry[c]++;
        request(c, g);
        timer_start(c, 1'b1);
      end else begin
        n_gap_retries++;
        report_gap(c);
      end
    end
  endtask

  // one event of the decide stage

  task automatic model_event();
    int src;
    int c;
    arrival_t a;
    src = int'(u_dut.dec_src_r);
    c = int'(u_dut.dec_ch_r);
    a = u_dut.dec_arr_r;
    ev_pushed = 1'b0;
    if (u_dut.dec_same_r && u_dut.use_last_r != '1) n_same_pop++;
    if (prev_cycle == cycle - 1 && prev_ch == c) begin
      if (prev_pushed) n_same_push++;
      if (src < 2 && prev_src < 2 && src != prev_src) n_same_cross++;
    end
    case (src)
      0, 1: model_arrival(src, a);
      2: model_service(c);
      default: model_timer(c);
    endcase
    if (trace)
      $display(
          "%0d: event src %0d ch %0d kind %0d seq %0d end %0d -> mode %0d E %0d pending %0d",
          cycle,
          src,
          c,
          a.kind,
          a.seq,
          a.seq_end,
          m_mode[c],
          m_e[c],
          m_pending[c]
      );
    prev_cycle = cycle;
    prev_ch = c;
    prev_src = src;
    prev_pushed = ev_pushed;
  endtask

  // checks of every cycle

  task automatic check_status();
    for (int c = 0; c < NUM_CH; c++) begin
      if (ch_status[c].mode != m_mode[c])
        fail($sformatf("ch %0d mode %0d, model %0d", c, ch_status[c].mode, m_mode[c]));
      if (m_mode[c] != MODE_ARMED && m_mode[c] != MODE_OFF && ch_status[c].expected != m_e[c])
        fail($sformatf("ch %0d E %0d, model %0d", c, ch_status[c].expected, m_e[c]));
      if (int'(ch_status[c].held) != m_held[c])
        fail($sformatf("ch %0d held %0d, model %0d", c, ch_status[c].held, m_held[c]));
      if (ch_status[c].learned != m_learned[c]) fail($sformatf("ch %0d learned flag", c));
      if (ch_status[c].draining != (m_mode[c] == MODE_OFF && !lists_empty(c)))
        fail($sformatf("ch %0d draining flag", c));
      if (ch_view[c].accept != (running(c) || m_mode[c] == MODE_ARMED))
        fail($sformatf("ch %0d view accept", c));
      if (ch_view[c].learn_any != (m_mode[c] == MODE_ARMED))
        fail($sformatf("ch %0d view learn_any", c));
      if (ch_view[c].dup_check != (running(c) && m_settle[c] == 0))
        fail($sformatf("ch %0d view dup_check", c));
      if (running(c) && ch_view[c].expected != m_e[c]) fail($sformatf("ch %0d view E", c));
      if (running(c) && ch_view[c].session != m_session[c])
        fail($sformatf("ch %0d view session", c));
      // a timer past its deadline is taken soon
      if (running(
              c
          ) && !m_pending[c] && m_timer_on[c] && ch_cfg[c].enable &&
              (m_mode[c] == MODE_WAIT || m_mode[c] == MODE_RECOVER) && !stall_rec &&
              (cycle - m_timer_start[c] > m_timer_window[c] + TIMER_SLACK))
        fail($sformatf("ch %0d timer overdue", c));
      // a channel turned off arms again in time
      if (ch_cfg[c].enable && m_mode[c] == MODE_OFF && !stall_rec &&
          (cycle - m_off_since[c] > QUIET_LIMIT))
        fail($sformatf("ch %0d not armed again", c));
    end
    for (int l = 0; l < NUM_LINE; l++) begin
      if (int'(hold_free[l]) != HOLD_DEPTH - m_desc_used[l])
        fail($sformatf(
             "line %0d hold free %0d, model %0d", l, hold_free[l], HOLD_DEPTH - m_desc_used[l]));
    end
  endtask

  task automatic check_events();
    for (int l = 0; l < NUM_LINE; l++) begin
      if (cnt_ev[l] != exp_cnt[l])
        fail($sformatf("line %0d counters %h, model %h", l, cnt_ev[l], exp_cnt[l]));
    end
    if (drained != exp_drained) fail("drained pulse");
    if (gcnt_ev[CNT_RETX_TIMEOUT] != exp_timeout) fail("retransmission timeout pulse");
    for (int k = 0; k < GLOBAL_CNT; k++) begin
      if (k != int'(CNT_RETX_TIMEOUT) && k != int'(CNT_SEQ_STALL) && gcnt_ev[k])
        fail($sformatf("global counter %0d pulsed", k));
    end
    if (gcnt_ev[CNT_SEQ_STALL]) n_stall++;
    for (int l = 0; l < NUM_LINE; l++) begin
      if (arr_ready[l] && !u_dut.rec_room) n_no_room_taken++;
      if (u_dut.arr_waited_r[l] && u_dut.arr_held_r[l] && u_dut.arr_decide_hazard[l])
        n_held_hazard++;
    end
  endtask

  // records leave in order and tile the sequence space
  task automatic take_record();
    int c;
    record_t e;
    c = int'(rec.ch);
    if (exp_rec[c].size() == 0) begin
      fail($sformatf("ch %0d record type %0d seq %0d not expected", c, rec.rtype, rec.seq));
      return;
    end
    e = exp_rec[c].pop_front();
    if (rec !== e) begin
      fail($sformatf(
           "ch %0d record %0d seq %0d skip %0d lost %0d, model %0d seq %0d skip %0d lost %0d",
           c,
           rec.rtype,
           rec.seq,
           rec.skip,
           rec.lost_count,
           e.rtype,
           e.seq,
           e.skip,
           e.lost_count
           ));
    end
    if (!tile_on[c] || tile_ended[c]) fail($sformatf("ch %0d record outside a session", c));
    case (rec.rtype)
      REC_DATA: begin
        int line;
        arrival_t a;
        n_rec_data++;
        if (rec.seq + SEQ_W'(rec.skip) != tile_next[c] || rec.skip >= rec.count)
          fail($sformatf("ch %0d data record does not tile at %0d", c, tile_next[c]));
        tile_next[c] = rec.seq + SEQ_W'(rec.count);
        line = int'(rec.src[0]);
        if (!id_used[line][rec.first_cell]) fail("record of a packet not held");
        a = id_arr[line][rec.first_cell];
        if (a.seq != rec.seq || a.count != rec.count || a.cells != rec.cells ||
            a.pay_bytes != rec.pay_bytes || a.retx != rec.src[1])
          fail("record does not match its packet");
        if (rec.cells != '0) release_id(line, int'(rec.first_cell));
      end
      REC_GAP: begin
        n_rec_gap++;
        if (rec.lost_seq != tile_next[c] || rec.lost_count == '0)
          fail($sformatf("ch %0d gap record does not tile at %0d", c, tile_next[c]));
        tile_next[c] = rec.lost_seq + rec.lost_count;
      end
      REC_END: begin
        n_rec_end++;
        if (rec.seq != tile_next[c]) fail($sformatf("ch %0d end record before its end", c));
        tile_ended[c] = 1'b1;
      end
      default: fail("record type");
    endcase
  endtask

  task automatic take_free(int l);
    free_t e;
    if (exp_free[l].size() == 0) begin
      fail($sformatf("line %0d free of %0d not expected", l, free_pkt[l].first_cell));
      return;
    end
    e = exp_free[l].pop_front();
    if (free_pkt[l] != e)
      fail($sformatf(
           "line %0d free %0d/%0d, model %0d/%0d",
           l,
           free_pkt[l].first_cell,
           free_pkt[l].cells,
           e.first_cell,
           e.cells
           ));
    if (!id_used[l][free_pkt[l].first_cell]) fail("free of a packet not held");
    else if (id_arr[l][free_pkt[l].first_cell].cells != free_pkt[l].cells)
      fail("free with the wrong cell count");
    release_id(l, int'(free_pkt[l].first_cell));
  endtask

  task automatic take_request();
    int c;
    retx_req_t e;
    c = int'(req.ch);
    n_req++;
    if (exp_req[c].size() == 0) begin
      fail($sformatf("ch %0d request %0d not expected", c, req.seq));
      return;
    end
    e = exp_req[c].pop_front();
    if (req != e)
      fail($sformatf("ch %0d request %0d+%0d, model %0d+%0d", c, req.seq, req.count, e.seq, e.count
           ));
    server_answer(req);
  endtask

  task automatic release_id(int l, int id);
    id_used[l][id] = 1'b0;
    id_free[l].push_back(id);
  endtask

  // traffic: lines, the publisher and the retransmission server

  // items of a line in the order of their due cycle
  task automatic schedule(int l, arrival_t a, int due);
    item_t it;
    int k;
    it.arr = a;
    it.gen = 0;
    it.due = due;
    k = sched[l].size();
    while (k > 0 && sched[l][k-1].due > due) k--;
    sched[l].insert(k, it);
  endtask

  // the checks a line makes at the header, then admission with a cell and an arrival slot
  task automatic admit(int l);
    item_t it;
    int c;
    int id;
    if (sched[l].size() == 0 || sched[l][0].due > cycle) return;
    if (admit_wait && (fifo[l].size() >= ARR_DEPTH || id_free[l].size() == 0)) return;
    it = sched[l].pop_front();
    c  = int'(it.arr.ch);
    if (!ch_view[c].accept) return;
    if (!ch_view[c].learn_any && it.arr.session != ch_view[c].session) return;
    if (ch_view[c].dup_check && it.arr.kind == ARR_DATA && it.arr.seq_end <= ch_view[c].expected &&
        $urandom_range(
            0, 1
        ) == 0)
      return;
    if (fifo[l].size() >= ARR_DEPTH || id_free[l].size() == 0) begin
      admit_drops++;
      return;
    end
    id = id_free[l].pop_front();
    it.arr.first_cell = CELL_W'(id);
    id_used[l][id] = 1'b1;
    id_arr[l][id] = it.arr;
    id_gen[l][id] = m_gen[c];
    it.gen = m_gen[c];
    fifo[l].push_back(it);
  endtask

  function automatic arrival_t make_arr(int c, arr_kind_e kind, logic retx, logic [SEQ_W-1:0] s,
                                        int count);
    arrival_t a;
    a = '0;
    a.kind = kind;
    a.retx = retx;
    a.ch = CH_W'(c);
    a.session = pub_session[c];
    a.seq = s;
    case (kind)
      ARR_DATA: begin
        a.count = MSG_CNT_W'(count);
        a.seq_end = s + SEQ_W'(count);
        a.pay_bytes = PAY_W'(count * $urandom_range(22, 60));
        a.cells = NCELL_W'($urandom_range(1, MAX_CELLS_TB));
      end
      ARR_HEARTBEAT: begin
        a.count   = COUNT_HEARTBEAT;
        a.seq_end = s;
        a.cells   = ($urandom_range(0, 9) == 0) ? NCELL_W'(1) : '0;
      end
      ARR_END: begin
        a.count   = COUNT_END;
        a.seq_end = s;
      end
      default: begin
        a.count   = MSG_CNT_W'(count);
        a.seq_end = s + SEQ_W'(count);
        a.cells   = NCELL_W'($urandom_range(1, MAX_CELLS_TB));
      end
    endcase
    return a;
  endfunction

  // one packet of a channel onto both lines, each copy lost or spoiled at random
  task automatic publish_one(int c);
    arrival_t a;
    int count;
    int k;
    logic lose[NUM_LINE];
    logic spoil[NUM_LINE];
    if (pub_end[c]) begin
      a = make_arr(c, ARR_END, 1'b0, pub_next[c], 0);
    end else if ($urandom_range(0, 99) < pub_hb_pct) begin
      a = make_arr(c, ARR_HEARTBEAT, 1'b0, pub_next[c], 0);
    end else begin
      count = $urandom_range(1, pub_max_count);
      a = make_arr(c, ARR_DATA, 1'b0, pub_next[c], count);
      pub_next[c] += SEQ_W'(count);
    end
    // a copy spoiled at the line's end is a loss as well
    for (int l = 0; l < NUM_LINE; l++) begin
      lose[l]  = ($urandom_range(0, 999) < pub_loss_pct);
      spoil[l] = !lose[l] && (a.kind == ARR_DATA) && ($urandom_range(0, 999) < pub_drop_pct);
    end
    if ((lose[0] || spoil[0]) && (lose[1] || spoil[1]) && $urandom_range(
            0, 99
        ) >= pub_both_pct) begin
      k = $urandom_range(0, 1);
      lose[k] = 1'b0;
      spoil[k] = 1'b0;
    end
    for (int l = 0; l < NUM_LINE; l++) begin
      arrival_t b;
      int due;
      b = a;
      if (spoil[l]) b.kind = ARR_DROP;
      due = cycle + pub_delay[c][l];
      if (due < pub_last_due[c][l]) due = pub_last_due[c][l];
      pub_last_due[c][l] = due;
      if (!lose[l]) schedule(l, b, due);
    end
  endtask

  task automatic publish();
    int c;
    if ($urandom_range(0, 99) >= pub_rate_pct) return;
    c = $urandom_range(0, NUM_CH - 1);
    if (!pub_on[c]) return;
    publish_one(c);
  endtask

  // the server answers a request with retransmissions on either line
  task automatic server_answer(retx_req_t q);
    logic [SEQ_W-1:0] s;
    logic [SEQ_W-1:0] stop;
    int c;
    int due;
    int k;
    if (srv_silent) return;
    c = int'(q.ch);
    s = q.seq;
    stop = q.seq + SEQ_W'(q.count);
    if (stop > pub_next[c]) stop = pub_next[c];
    due = cycle + srv_delay;
    while (s < stop) begin
      arrival_t a;
      k = $urandom_range(1, 3);
      if (s + SEQ_W'(k) > stop) k = int'(stop - s);
      a = make_arr(c, ARR_DATA, 1'b1, s, k);
      a.session = q.session;
      if ($urandom_range(0, 99) >= srv_loss_pct) schedule($urandom_range(0, 1), a, due);
      s += SEQ_W'(k);
      due += $urandom_range(1, 4);
    end
  endtask

  // one cycle

  task automatic drive();
    for (int c = 0; c < NUM_CH; c++) begin
      cfg_d[c] = ch_cfg[c];
      m_off_prev[c] = m_off[c];
      m_off[c] = (m_off[c] || (!cfg_d[c].enable && m_mode_start[c] != MODE_OFF)) &&
          !m_turned_off[c];
    end
    send_all();
    rec_ready = !stall_rec && ($urandom_range(0, 99) < rec_pct);
    req_ready = ($urandom_range(0, 99) < req_pct);
    for (int l = 0; l < NUM_LINE; l++) begin
      free_ready[l] = ($urandom_range(0, 99) < free_pct);
      admit(l);
      arr_valid[l] = (fifo[l].size() != 0);
      arr[l] = arr_valid[l] ? fifo[l][0].arr : arrival_t'($urandom);
    end
  endtask

  task automatic observe();
    if (trace)
      $display(
          "%0d: arr %0d/%0d %0d/%0d %0d/%0d rec %0d/%0d",
          cycle,
          arr_valid[0],
          arr_ready[0],
          arr_valid[1],
          arr_ready[1],
          arr[1].seq,
          u_dut.rec_room,
          rec_valid,
          rec_ready
      );
    check_events();
    check_status();
    for (int l = 0; l < NUM_LINE; l++) begin
      exp_cnt[l] = '0;
      ev_cnt[l]  = '0;
    end
    ev_drained = 1'b0;
    ev_timeout = 1'b0;
    ev_counts  = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      m_mode_start[c] = m_mode[c];
      m_turned_off[c] = 1'b0;
    end
    if (u_dut.dec_valid_r) model_event();
    for (int l = 0; l < NUM_LINE; l++) exp_cnt[l] = ev_cnt[l];
    exp_drained = ev_drained;
    exp_timeout = ev_timeout;
    if (rec_valid && rec_ready) take_record();
    if (req_valid && req_ready) take_request();
    for (int l = 0; l < NUM_LINE; l++) begin
      if (free_valid[l] && free_ready[l]) take_free(l);
      if (arr_ready[l]) begin
        if (fifo[l].size() == 0) fail("arrival taken from an empty queue");
        else void'(fifo[l].pop_front());
      end
    end
    mirror_settle();
  endtask

  // every cycle is driven and checked here, and the scenarios wait for it
  logic tb_run;
  event cycle_done;

  always @(negedge clk) begin
    if (tb_run) begin
      cycle++;
      drive();
      #1;
      observe();
      ->cycle_done;
    end
  end

  task automatic step();
    @(cycle_done);
  endtask

  always @(posedge clk) begin
    if (trace)
      $display(
          "%0t posedge: B %0d/%0d seq %0d src_gnt %b room %0d",
          $time,
          arr_valid[1],
          arr_ready[1],
          arr[1].seq,
          u_dut.src_gnt,
          u_dut.rec_room
      );
  end

  // the lines see a mode change some cycles after it, and a channel turned off arms again
  // only once both arrival queues were seen empty after that
  task automatic mirror_settle();
    logic [NUM_LINE-1:0] empty;
    for (int l = 0; l < NUM_LINE; l++) empty[l] = !arr_valid[l];
    for (int c = 0; c < NUM_CH; c++) begin
      m_settle_prev[c] = m_settle[c];
      m_quiet_prev[c]  = m_quiet[c];
      if (m_quiet_clear[c]) m_quiet[c] = '0;
      else if (m_settle[c] == 0) m_quiet[c] = m_quiet[c] | empty;
      if (m_settle_write[c]) m_settle[c] = SETTLE_CYCLES;
      else if (m_settle[c] != 0) m_settle[c]--;
      m_settle_write[c] = 1'b0;
      m_quiet_clear[c]  = 1'b0;
    end
  endtask

  task automatic clear_model();
    for (int c = 0; c < NUM_CH; c++) begin
      m_mode[c] = MODE_OFF;
      m_e[c] = '0;
      m_l[c][0] = '0;
      m_l[c][1] = '0;
      m_end_valid[c] = 1'b0;
      m_end_seq[c] = '0;
      m_retry[c] = 0;
      m_held[c] = 0;
      m_session[c] = '0;
      m_learned[c] = 1'b0;
      m_pending[c] = 1'b0;
      m_list[c][0].delete();
      m_list[c][1].delete();
      m_timer_on[c] = 1'b0;
      m_timer_start[c] = 0;
      m_timer_window[c] = 0;
      m_settle[c] = 0;
      m_quiet[c] = '1;
      m_gen[c] = 0;
      m_armed_at[c] = 0;
      m_off_since[c] = 0;
      exp_rec[c].delete();
      exp_req[c].delete();
      tile_on[c] = 1'b0;
      tile_ended[c] = 1'b0;
      tile_next[c] = '0;
      pub_on[c] = 1'b0;
      pub_end[c] = 1'b0;
    end
    for (int l = 0; l < NUM_LINE; l++) begin
      exp_free[l].delete();
      exp_cnt[l] = '0;
      m_desc_used[l] = 0;
      sched[l].delete();
      fifo[l].delete();
      id_free[l].delete();
      for (int i = 0; i < POOL_IDS; i++) begin
        id_used[l][i] = 1'b0;
        id_free[l].push_back(i);
      end
    end
    exp_drained = 1'b0;
    exp_timeout = 1'b0;
  endtask

  // scenarios

  task automatic set_global(int skew, int timeout, int retries, int max_count);
    global_cfg.skew_window = SKEW_W'(skew);
    global_cfg.retx_timeout = TIMEOUT_W'(timeout);
    global_cfg.retx_retries = RETRY_W'(retries);
    global_cfg.retx_max_count = MSG_CNT_W'(max_count);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    tb_run = 1'b0;
    rst_n = 1'b0;
    global_cfg = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      ch_cfg[c] = '0;
      pub_session[c] = SESSION_W'({$urandom, $urandom, $urandom});
      pub_delay[c][0] = 0;
      pub_delay[c][1] = 0;
      pub_last_due[c][0] = 0;
      pub_last_due[c][1] = 0;
      pub_next[c] = '0;
    end
    for (int l = 0; l < NUM_LINE; l++) begin
      arr_valid[l] = 1'b0;
      arr[l] = '0;
      free_ready[l] = 1'b1;
    end
    rec_ready = 1'b1;
    req_ready = 1'b1;
    rec_pct = 100;
    free_pct = 100;
    req_pct = 100;
    stall_rec = 1'b0;
    srv_delay = 50;
    srv_loss_pct = 0;
    srv_silent = 1'b0;
    pub_rate_pct = 0;
    pub_loss_pct = 0;
    pub_both_pct = 0;
    pub_hb_pct = 0;
    pub_drop_pct = 0;
    pub_max_count = 1;
    admit_drops = 0;
    admit_wait = 1'b1;
    other_session = 1'b0;
    send_q.delete();
    prev_cycle = -10;
    repeat (3) @(negedge clk);
    clear_model();
    for (int c = 0; c < NUM_CH; c++) begin
      cfg_d[c] = ch_cfg[c];
      m_settle_prev[c] = 0;
      m_quiet_prev[c] = '1;
      m_settle_write[c] = 1'b0;
      m_quiet_clear[c] = 1'b0;
      m_off[c] = 1'b0;
      m_off_prev[c] = 1'b0;
      m_mode_start[c] = MODE_OFF;
      m_turned_off[c] = 1'b0;
    end
    rst_n = 1'b1;
    cycle++;
    #1;
    mirror_settle();
    tb_run = 1'b1;
  endtask

  task automatic config_ch(int c, logic learn, logic retx, logic [SEQ_W-1:0] start, int hold_limit);
    ch_cfg[c].learn = learn;
    ch_cfg[c].retx_en = retx;
    ch_cfg[c].start = start;
    ch_cfg[c].hold_limit = HELD_W'(hold_limit);
    ch_cfg[c].session = pub_session[c];
    ch_cfg[c].group_ip = 32'(c);
    pub_next[c] = start;
  endtask

  task automatic enable_ch(int c);
    int n;
    ch_cfg[c].enable = 1'b1;
    n = 0;
    while (m_mode[c] == MODE_OFF) begin
      step();
      n++;
      if (n > QUIET_LIMIT) begin
        fail($sformatf("ch %0d does not arm", c));
        return;
      end
    end
  endtask

  task automatic disable_ch(int c);
    int n;
    ch_cfg[c].enable = 1'b0;
    pub_on[c] = 1'b0;
    n = 0;
    while (m_mode[c] != MODE_OFF || !lists_empty(
        c
    )) begin
      step();
      n++;
      if (n > QUIET_LIMIT) begin
        fail($sformatf("ch %0d does not turn off", c));
        return;
      end
    end
  endtask


  task automatic send(int l, int c, arr_kind_e kind, logic [SEQ_W-1:0] s, int count,
                      logic retx = 1'b0);
    send_t r;
    r.line = l;
    r.ch = c;
    r.kind = kind;
    r.seq = s;
    r.count = count;
    r.retx = retx;
    send_q.push_back(r);
  endtask

  task automatic send_all();
    while (send_q.size() != 0) begin
      send_t r;
      arrival_t a;
      r = send_q.pop_front();
      a = make_arr(r.ch, r.kind, r.retx, r.seq, r.count);
      if (other_session && r.line == 1) a.session = ~a.session;
      if (a.seq_end > pub_next[r.ch]) pub_next[r.ch] = a.seq_end;
      schedule(r.line, a, cycle);
    end
  endtask

  function automatic logic idle_now();
    logic idle;
    idle = !u_dut.dec_valid_r && !u_dut.out_rec_valid_r && !u_dut.out_req_valid_r &&
        (u_dut.service_want == '0) && (u_dut.service_req_r == '0) && !rec_valid && !req_valid;
    for (int l = 0; l < NUM_LINE; l++) begin
      idle = idle && (sched[l].size() == 0) && (fifo[l].size() == 0) && !free_valid[l] &&
          (exp_free[l].size() == 0) && !u_dut.out_free_valid_r[l];
    end
    for (int c = 0; c < NUM_CH; c++) begin
      idle = idle && (exp_rec[c].size() == 0) && (exp_req[c].size() == 0) &&
          !(ch_cfg[c].enable && m_mode[c] == MODE_OFF);
    end
    return idle;
  endfunction

  task automatic wait_idle(input string what, input int limit = 20000);
    int quiet_cycles;
    int n;
    quiet_cycles = 0;
    n = 0;
    while (quiet_cycles < 4) begin
      step();
      quiet_cycles = idle_now() ? quiet_cycles + 1 : 0;
      n++;
      if (n > limit) begin
        fail($sformatf("%s: not idle after %0d cycles", what, limit));
        return;
      end
    end
  endtask

  task automatic idle(int n);
    repeat (n) step();
  endtask

  task automatic expect_state(int c, mode_e mode, logic [SEQ_W-1:0] e, input string what);
    if (m_mode[c] != mode || m_e[c] != e)
      fail($sformatf(
           "%s: ch %0d mode %0d E %0d, wanted mode %0d E %0d", what, c, m_mode[c], m_e[c], mode, e
           ));
  endtask

  task automatic all_off();
    for (int c = 0; c < NUM_CH; c++) begin
      ch_cfg[c].enable = 1'b0;
      pub_on[c] = 1'b0;
    end
    for (int c = 0; c < NUM_CH; c++) disable_ch(c);
    wait_idle("all channels off");
  endtask

  // the decision table in every mode
  task automatic test_table();
    int gaps;
    set_global(200, 300, 2, 16);
    config_ch(0, 1'b0, 1'b0, 100, 2000);
    enable_ch(0);
    expect_state(0, MODE_RUN, 100, "armed");
    send(0, 0, ARR_DATA, 100, 2);
    wait_idle("forward");
    expect_state(0, MODE_RUN, 102, "forward");
    send(1, 0, ARR_DATA, 100, 2);
    send(1, 0, ARR_DATA, 101, 2);
    wait_idle("duplicate and skip");
    expect_state(0, MODE_RUN, 103, "duplicate and skip");
    send(0, 0, ARR_DATA, 105, 1);
    wait_idle("hold");
    expect_state(0, MODE_WAIT, 103, "hold");
    send(0, 0, ARR_HEARTBEAT, 106, 0);
    send(1, 0, ARR_DATA, 101, 1, 1'b1);
    send(0, 0, ARR_HEARTBEAT, 103, 0, 1'b1);
    send(1, 0, ARR_DATA, 103, 2);
    wait_idle("filled by the other line");
    expect_state(0, MODE_RUN, 106, "filled by the other line");
    if (m_list[0][0].size() != 0) fail("held packet left behind");

    // the window ends without retransmission
    gaps = n_rec_gap;
    send(0, 0, ARR_DATA, 110, 1);
    idle(20);
    expect_state(0, MODE_WAIT, 106, "window runs");
    idle(220);
    wait_idle("window ends");
    expect_state(0, MODE_RUN, 111, "window ends");
    if (n_rec_gap != gaps + 1) fail("no gap record at the window's end");
    send(1, 0, ARR_DATA, 106, 4);
    send(1, 0, ARR_DATA, 110, 1);
    send(1, 0, ARR_HEARTBEAT, 111, 0);
    wait_idle("late line");
    expect_state(0, MODE_RUN, 111, "late line");

    // a retransmission in the gap, and one outside it
    ch_cfg[0].retx_en = 1'b1;
    srv_silent = 1'b1;
    idle(2);
    send(0, 0, ARR_DATA, 115, 2);
    send(1, 0, ARR_DATA, 116, 1);
    wait_idle("request", 400);
    expect_state(0, MODE_RECOVER, 111, "request");
    send(1, 0, ARR_DATA, 108, 2, 1'b1);
    send(0, 0, ARR_DATA, 111, 2, 1'b1);
    send(1, 0, ARR_DATA, 113, 2, 1'b1);
    wait_idle("recovered");
    expect_state(0, MODE_RUN, 117, "recovered");
    srv_silent = 1'b0;
    all_off();
  endtask

  // the review's FR3 case: a channel decides while its re-examination waits
  task automatic test_fr3();
    localparam int FR3_CH = NUM_CH - 1;
    int gaps;
    set_global(20000, 300, 2, 16);
    srv_silent = 1'b1;
    for (int c = 0; c < NUM_CH - 2; c++) begin
      config_ch(c, 1'b0, 1'b0, 0, 2000);
      enable_ch(c);
    end
    config_ch(FR3_CH, 1'b0, 1'b0, 100, 2000);
    enable_ch(FR3_CH);
    for (int c = 0; c < NUM_CH - 2; c++) begin
      for (int k = 1; k <= 4; k++) send(0, c, ARR_DATA, SEQ_W'(k), 1);
    end
    send(0, FR3_CH, ARR_DATA, 101, 1);
    send(0, FR3_CH, ARR_DATA, 102, 1);
    wait_idle("fr3 setup");
    expect_state(FR3_CH, MODE_WAIT, 100, "fr3 setup");
    gaps = n_rec_gap;
    n_pending_hold = 0;
    for (int c = 0; c < NUM_CH - 2; c++) send(1, c, ARR_DATA, 0, 1);
    send(1, FR3_CH, ARR_DATA, 100, 1);
    send(1, FR3_CH, ARR_DATA, 101, 1);
    send(1, FR3_CH, ARR_DATA, 103, 1);
    wait_idle("fr3");
    if (n_pending_hold == 0) fail("fr3: no hold while the re-examination was pending");
    if (n_rec_gap != gaps) fail("fr3: gap record");
    expect_state(FR3_CH, MODE_RUN, 104, "fr3");
    for (int c = 0; c < NUM_CH - 2; c++) expect_state(c, MODE_RUN, 5, "fr3 others");
    srv_silent = 1'b0;
    all_off();
  endtask

  // Records stalled in the catch-up of one channel. The record queue fills with the forwarded
  // packets and the re-examination waits for room, while duplicates and packets above E that
  // are held behind the pending re-examination are still taken from both lines.
  task automatic test_record_room();
    localparam int ROOM_CH = 14;
    localparam int HELD = 8;
    localparam int AHEAD = 6;
    int taken[NUM_LINE];
    set_global(20000, 300, 2, 16);
    config_ch(ROOM_CH, 1'b0, 1'b0, 0, 2000);
    enable_ch(ROOM_CH);
    for (int k = 1; k <= HELD; k++) send(0, ROOM_CH, ARR_DATA, SEQ_W'(k), 1);
    wait_idle("record room setup");
    expect_state(ROOM_CH, MODE_WAIT, 0, "record room setup");

    stall_rec = 1'b1;
    send(1, ROOM_CH, ARR_DATA, 0, 1);
    idle(40);
    if (!m_pending[ROOM_CH] || m_e[ROOM_CH] < 4 || m_e[ROOM_CH] > HELD)
      fail($sformatf(
           "record room: E %0d pending %0b with records stalled", m_e[ROOM_CH], m_pending[ROOM_CH]
           ));
    for (int k = 1; k < int'(m_e[ROOM_CH]); k++) send(1, ROOM_CH, ARR_DATA, SEQ_W'(k), 1, 1'b1);
    for (int k = HELD + 1; k <= HELD + AHEAD; k++) send(0, ROOM_CH, ARR_DATA, SEQ_W'(k), 1);
    for (int l = 0; l < NUM_LINE; l++) taken[l] = 0;
    for (int t = 0; t < 60; t++) begin
      step();
      for (int l = 0; l < NUM_LINE; l++) if (arr_ready[l]) taken[l]++;
    end
    if (taken[0] != AHEAD || fifo[0].size() != 0 || fifo[1].size() != 0 || sched[1].size() != 0)
      fail($sformatf(
           "record room: %0d of %0d packets above E taken, %0d and %0d arrivals waiting",
           taken[0],
           AHEAD,
           fifo[0].size(),
           fifo[1].size()
           ));
    if (m_list[ROOM_CH][0].size() == 0 || !m_pending[ROOM_CH])
      fail("record room: the catch-up ended with records stalled");

    stall_rec = 1'b0;
    wait_idle("record room");
    expect_state(ROOM_CH, MODE_RUN, HELD + AHEAD + 1, "record room");
    all_off();
  endtask

  // gap outcomes: recovered, reported after the retries, by the hold limit, by drain
  task automatic test_outcomes();
    int reqs;
    int gaps;
    set_global(100, 120, 2, 16);
    srv_delay = 40;
    config_ch(1, 1'b0, 1'b1, 0, 2000);
    enable_ch(1);
    send(0, 1, ARR_DATA, 5, 1);
    send(1, 1, ARR_DATA, 6, 1);
    wait_idle("recovered by retransmission");
    expect_state(1, MODE_RUN, 7, "recovered by retransmission");

    reqs = n_req;
    gaps = n_rec_gap;
    srv_silent = 1'b1;
    config_ch(2, 1'b0, 1'b1, 0, 2000);
    enable_ch(2);
    send(0, 2, ARR_DATA, 5, 1);
    send(1, 2, ARR_DATA, 6, 1);
    idle(600);
    wait_idle("retries spent");
    expect_state(2, MODE_RUN, 7, "retries spent");
    if (n_req != reqs + 3) fail($sformatf("%0d requests, wanted 3", n_req - reqs));
    if (n_rec_gap != gaps + 1) fail("no gap record after the retries");
    srv_silent = 1'b0;

    gaps = n_rec_gap;
    config_ch(3, 1'b0, 1'b1, 0, 3);
    enable_ch(3);
    for (int k = 1; k <= 4; k++) send(0, 3, ARR_DATA, SEQ_W'(k), 1);
    wait_idle("hold limit", 300);
    if (n_gap_limit == 0) fail("hold limit not reached");
    if (n_rec_gap == gaps) fail("no gap record at the hold limit");

    config_ch(4, 1'b0, 1'b0, 0, 2000);
    enable_ch(4);
    for (int k = 1; k <= 3; k++) send(0, 4, ARR_DATA, SEQ_W'(k), 1);
    wait_idle("held before drain", 60);
    if (m_list[4][0].size() != 3) fail("drain setup");
    disable_ch(4);
    all_off();
  endtask

  // hold store full
  task automatic test_hold_full();
    localparam int CHANNELS = HOLD_DEPTH / 8;
    set_global(20000, 300, 2, 16);
    for (int c = 0; c < CHANNELS; c++) begin
      config_ch(c, 1'b0, 1'b0, 0, 2000);
      enable_ch(c);
    end
    for (int c = 0; c < CHANNELS; c++) begin
      for (int k = 1; k <= 8; k++) send(0, c, ARR_DATA, SEQ_W'(k), 1);
    end
    send(0, 0, ARR_DATA, 9, 1);
    wait_idle("hold store full");
    if (n_ovf_hold == 0) fail("no OVF_HOLD");
    if (hold_free[0] != '0) fail("hold store of line A not full");
    for (int c = 0; c < CHANNELS; c++) send(1, c, ARR_DATA, 0, 1);
    wait_idle("hold store emptied");
    for (int c = 1; c < CHANNELS; c++) expect_state(c, MODE_RUN, 9, "hold store emptied");
    all_off();
  endtask

  // learning, and another session admitted before the first was learned
  task automatic test_learning();
    set_global(200, 300, 2, 16);
    config_ch(5, 1'b1, 1'b0, 77, 2000);
    enable_ch(5);
    if (m_mode[5] != MODE_ARMED) fail("not armed for learning");
    send(0, 5, ARR_DATA, 1000, 2);
    other_session = 1'b1;
    send(1, 5, ARR_DATA, 1000, 2);
    step();
    other_session = 1'b0;
    wait_idle("learning");
    if (!m_learned[5] || m_e[5] != 1002) fail("session not learned");
    if (n_err_session == 0) fail("no ERR_SESSION");
    pub_session[5] = m_session[5];
    send(1, 5, ARR_DATA, 1002, 3);
    send(0, 5, ARR_DATA, 1002, 3);
    wait_idle("after learning");
    expect_state(5, MODE_RUN, 1005, "after learning");

    // first packet a heartbeat
    disable_ch(5);
    config_ch(6, 1'b1, 1'b0, 0, 2000);
    enable_ch(6);
    send(1, 6, ARR_HEARTBEAT, 500, 0);
    wait_idle("learn from a heartbeat");
    expect_state(6, MODE_RUN, 500, "learn from a heartbeat");
    pub_session[6] = m_session[6];
    send(0, 6, ARR_DATA, 500, 1);
    wait_idle("after a heartbeat");
    expect_state(6, MODE_RUN, 501, "after a heartbeat");
    all_off();
  endtask

  // a session learned from its end packet, whose record carries the end's number
  task automatic test_learn_from_end();
    set_global(200, 300, 2, 16);
    config_ch(10, 1'b1, 1'b0, 0, 2000);
    enable_ch(10);
    if (m_mode[10] != MODE_ARMED) fail("not armed for learning");
    send(1, 10, ARR_END, 700, 0);
    wait_idle("learn from an end");
    expect_state(10, MODE_ENDED, 700, "learn from an end");
    if (!m_learned[10]) fail("learn from an end: session not learned");
    all_off();
  endtask

  // end of the session with and without held packets
  task automatic test_end();
    set_global(20000, 300, 2, 16);
    config_ch(6, 1'b0, 1'b0, 0, 2000);
    enable_ch(6);
    send(0, 6, ARR_DATA, 0, 5);
    send(1, 6, ARR_DATA, 0, 5);
    send(0, 6, ARR_END, 5, 0);
    wait_idle("end");
    expect_state(6, MODE_ENDED, 5, "end");
    send(1, 6, ARR_END, 5, 0);
    wait_idle("after the end");

    // the end is reached by a re-examination, with a copy still held on the other line
    config_ch(7, 1'b0, 1'b0, 40, 2000);
    enable_ch(7);
    send(0, 7, ARR_DATA, 41, 4);
    send(0, 7, ARR_DATA, 45, 5);
    send(0, 7, ARR_END, 50, 0);
    wait_idle("end held setup");
    send(1, 7, ARR_DATA, 45, 5);
    send(1, 7, ARR_END, 50, 0);
    wait_idle("end with held packets");
    expect_state(7, MODE_ENDED, 50, "end with held packets");
    if (!lists_empty(7)) fail("held packet after the end");

    // the end packet arrives before the last data
    config_ch(8, 1'b0, 1'b0, 0, 2000);
    enable_ch(8);
    send(0, 8, ARR_END, 3, 0);
    wait_idle("early end");
    send(1, 8, ARR_DATA, 0, 3);
    wait_idle("end reached by data");
    expect_state(8, MODE_ENDED, 3, "end reached by data");
    all_off();
  endtask

  // turned off with packets held, armed again with a lower E
  task automatic test_off_rearm();
    set_global(20000, 300, 2, 16);
    config_ch(9, 1'b0, 1'b0, 1000, 2000);
    enable_ch(9);
    for (int k = 5; k <= 7; k++) send(0, 9, ARR_DATA, 1000 + SEQ_W'(k), 1);
    wait_idle("off setup", 100);
    expect_state(9, MODE_WAIT, 1000, "off setup");
    send(1, 9, ARR_DATA, 1000, 1);
    ch_cfg[9].enable = 1'b0;
    idle(2);
    ch_cfg[9].start  = 10;
    ch_cfg[9].enable = 1'b1;
    wait_idle("off and drained");
    if (n_drained == 0) fail("no drained pulse");
    expect_state(9, MODE_RUN, 10, "armed again");
    pub_next[9] = 10;
    send(0, 9, ARR_DATA, 10, 2);
    send(1, 9, ARR_DATA, 10, 2);
    wait_idle("after arming again");
    expect_state(9, MODE_RUN, 12, "after arming again");

    // an arrival queued before the turn-off is drained, not decided against the new E
    config_ch(10, 1'b0, 1'b0, 500, 2000);
    enable_ch(10);
    config_ch(11, 1'b0, 1'b0, 100, 2000);
    enable_ch(11);
    free_pct = 0;
    for (int k = 0; k < ARR_DEPTH; k++) send(0, 11, ARR_DROP, SEQ_W'(k), 1);
    for (int k = 0; k < ARR_DEPTH - 1; k++) send(1, 11, ARR_DROP, SEQ_W'(k), 1);
    send(1, 10, ARR_DATA, 500, 1);
    idle(ARR_DEPTH + 4);
    ch_cfg[10].enable = 1'b0;
    free_pct = 100;
    while (m_mode[10] != MODE_OFF) step();
    free_pct = 0;
    idle(SETTLE_CYCLES * 3);
    if (fifo[1].size() == 0 || fifo[1][fifo[1].size()-1].arr.ch != 10)
      fail("turn-off setup: the packet of the channel left the queue");
    ch_cfg[10].start = 5;
    ch_cfg[10].enable = 1'b1;
    free_pct = 100;
    wait_idle("queued before the turn-off");
    expect_state(10, MODE_RUN, 5, "queued before the turn-off");

    // ENABLE cleared and set again while the sequencer is held still turns the channel off
    config_ch(12, 1'b0, 1'b0, 300, 2000);
    enable_ch(12);
    free_pct = 0;
    for (int k = 0; k < ARR_DEPTH; k++) send(0, 11, ARR_DROP, SEQ_W'(k), 1);
    idle(ARR_DEPTH + 4);
    ch_cfg[12].enable = 1'b0;
    idle(3);
    ch_cfg[12].start = 30;
    ch_cfg[12].enable = 1'b1;
    free_pct = 100;
    wait_idle("enable toggled");
    expect_state(12, MODE_RUN, 30, "enable toggled");
    all_off();
  endtask

  // random traffic on every channel
  task automatic test_random(input string name, int cycles, int skew, int timeout, int retries,
                             int max_count, int max_delay, int loss, int both, int rate,
                             logic expect_no_gap);
    int gaps;
    int drops;
    int ovf;
    set_global(skew, timeout, retries, max_count);
    for (int c = 0; c < NUM_CH; c++) begin
      int d;
      config_ch(c, ($urandom_range(0, 3) == 0), ($urandom_range(0, 2) != 0),
                {$urandom, $urandom} >> $urandom_range(1, 40), $urandom_range(8, 400));
      if (expect_no_gap) ch_cfg[c].hold_limit = HELD_W'(2000);
      d = $urandom_range(0, max_delay);
      pub_delay[c][0] = ($urandom_range(0, 1) == 1) ? d : 0;
      pub_delay[c][1] = (pub_delay[c][0] == 0) ? d : 0;
      pub_last_due[c][0] = 0;
      pub_last_due[c][1] = 0;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      enable_ch(c);
      if (m_mode[c] == MODE_ARMED) pub_next[c] = {$urandom, $urandom} >> $urandom_range(1, 40);
      pub_on[c]  = 1'b1;
      pub_end[c] = 1'b0;
    end
    admit_wait = 1'b0;
    pub_rate_pct = rate;
    pub_loss_pct = loss;
    pub_both_pct = both;
    pub_hb_pct = 5;
    pub_drop_pct = 5;
    pub_max_count = 4;
    gaps = n_rec_gap;
    drops = admit_drops;
    ovf = n_ovf_hold;
    for (int t = 0; t < cycles; t++) begin
      publish();
      step();
    end
    // end every session, then let every gap close
    for (int c = 0; c < NUM_CH; c++) begin
      if ($urandom_range(0, 1) == 0) begin
        pub_end[c] = 1'b1;
        publish_one(c);
      end
      pub_on[c] = 1'b0;
    end
    idle(skew + (retries + 2) * timeout + 2 * max_delay + 600);
    wait_idle(name, 40000);
    if (expect_no_gap && (admit_drops != drops || n_ovf_hold != ovf))
      fail($sformatf(
           "%s: %0d packets dropped at admission, %0d for a full hold store",
           name,
           admit_drops - drops,
           n_ovf_hold - ovf
           ));
    if (expect_no_gap && n_rec_gap != gaps)
      fail($sformatf("%s: %0d gap records", name, n_rec_gap - gaps));
    if ($test$plusargs("verbose"))
      $display(
          "%s: %0d gap records, %0d drops at admission", name, n_rec_gap - gaps, admit_drops - drops
      );
    admit_wait = 1'b1;
    all_off();
  endtask

  // records stalled, then ready half the time
  task automatic test_backpressure();
    set_global(800, 1500, 1, 32);
    for (int c = 0; c < 8; c++) begin
      config_ch(c, 1'b0, 1'b1, SEQ_W'(c) * 1000, 2000);
      pub_delay[c][0] = 0;
      pub_delay[c][1] = $urandom_range(0, 100);
      pub_last_due[c][0] = 0;
      pub_last_due[c][1] = 0;
      enable_ch(c);
      pub_on[c] = 1'b1;
    end
    admit_wait = 1'b0;
    pub_rate_pct = 30;
    pub_loss_pct = 10;
    pub_both_pct = 20;
    pub_hb_pct = 5;
    pub_drop_pct = 5;
    pub_max_count = 3;
    rec_pct = 50;
    free_pct = 50;
    for (int t = 0; t < 3000; t++) begin
      publish();
      step();
    end
    stall_rec = 1'b1;
    for (int t = 0; t < 4000; t++) begin
      if (t % 4 == 0) publish();
      step();
    end
    stall_rec = 1'b0;
    for (int t = 0; t < 3000; t++) begin
      publish();
      step();
    end
    for (int c = 0; c < 8; c++) pub_on[c] = 1'b0;
    rec_pct  = 100;
    free_pct = 100;
    idle(800 + 3 * 1500 + 400);
    wait_idle("back-pressure", 40000);
    admit_wait = 1'b1;
    all_off();
  endtask

  task automatic final_checks();
    for (int l = 0; l < NUM_LINE; l++) begin
      for (int i = 0; i < POOL_IDS; i++) begin
        if (id_used[l][i]) begin
          fail($sformatf("line %0d packet %0d never freed", l, i));
          break;
        end
      end
      if (int'(hold_free[l]) != HOLD_DEPTH) fail("hold descriptors left in use");
    end
    if (n_filled == 0) fail("no gap filled by the other line");
    if (n_retx_fwd == 0) fail("no retransmission forwarded");
    if (n_gap_retries == 0) fail("no gap reported after the retries");
    if (n_gap_noretx == 0) fail("no gap reported without retransmission");
    if (n_gap_limit == 0) fail("no gap reported at the hold limit");
    if (n_drained == 0) fail("no channel drained");
    if (n_ovf_hold == 0) fail("no OVF_HOLD");
    if (n_err_session == 0) fail("no ERR_SESSION");
    if (n_end_held == 0) fail("no end with held packets");
    if (n_end_empty == 0) fail("no end without held packets");
    if (n_same_pop == 0) fail("no decision after a pop on the same channel");
    if (n_same_push == 0) fail("no decision after a push on the same channel");
    if (n_same_cross == 0) fail("no decisions from both lines on one channel back to back");
    if (n_reexam_fwd == 0 || n_reexam_dup == 0) fail("re-examination not seen");
    if (n_learn == 0) fail("no learning");
    if (n_arm_lower == 0) fail("no arming with a lower E");
    if (n_timeout == 0) fail("no retransmission timeout");
    if (n_stall == 0) fail("no stall");
    if (n_no_room_taken == 0) fail("no arrival taken without record room");
    if ($test$plusargs("verbose")) begin
      $display("records %0d data %0d gap %0d end, %0d requests", n_rec_data, n_rec_gap, n_rec_end,
               n_req);
      $display("filled %0d retx %0d retries %0d noretx %0d limit %0d drain %0d ovf %0d", n_filled,
               n_retx_fwd, n_gap_retries, n_gap_noretx, n_gap_limit, n_drain, n_ovf_hold);
      $display("same pop %0d push %0d cross %0d reexam %0d/%0d stalls %0d drops %0d", n_same_pop,
               n_same_push, n_same_cross, n_reexam_fwd, n_reexam_dup, n_stall, admit_drops);
      $display("arrivals taken without record room %0d, held class dropped in flight %0d",
               n_no_room_taken, n_held_hazard);
    end
  endtask

  task automatic run_all();
    reset_dut();
    test_table();
    test_fr3();
    test_outcomes();
    test_hold_full();
    test_learning();
    test_learn_from_end();
    test_end();
    test_off_rearm();
    test_record_room();
    test_random("line arbitration", 20000, 400, 600, 2, 64, 200, 20, 0, 30, 1'b1);
    test_random("losses", 20000, 100, 400, 2, 0, 60, 30, 30, 40, 1'b0);
    test_random("small windows", 10000, 0, 50, 1, 8, 20, 40, 50, 50, 1'b0);
    test_backpressure();
    final_checks();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    rst_n  = 1'b0;
    errors = 0;
    cycle  = 0;
    tb_run = 1'b0;
    run_all();
    if (errors != 0) $fatal(1, "TEST FAILED seed=%0d errors=%0d", seed, errors);
    $display("TEST PASSED seed=%0d", seed);
    $finish;
  end

  // cycle watchdog
  initial begin
    #(CYCLE_NS * WATCHDOG_CYCLES);
    $fatal(1, "TEST FAILED seed=%0d: watchdog", seed);
  end

endmodule
