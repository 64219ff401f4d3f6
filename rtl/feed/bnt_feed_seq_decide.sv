module bnt_feed_seq_decide
  import bnt_feed_pkg::*;
  import bnt_feed_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // event and the channel's state after the bypass
    input logic                       i_valid,
    input ev_src_e                    i_src,
    input logic        [    CH_W-1:0] i_ch,
    input arrival_t                   i_arr,
    input ch_state_t                  i_state,
    input timer_view_t                i_timer,
    input logic                       i_settled,
    input logic                       i_quiet,
    input logic        [NUM_LINE-1:0] i_head_valid,
    input logic        [NUM_LINE-1:0] i_head_multi,
    input hold_desc_t                 i_head        [NUM_LINE],
    input logic        [NUM_LINE-1:0] i_hold_room,
    input ch_cfg_t                    i_cfg,
    input logic                       i_off_req,
    input logic        [ RETRY_W-1:0] i_retx_retries,

    // state and timer written back
    output ch_state_t o_state,
    output timer_op_e o_timer_op,
    output logic      o_settle,
    output logic      o_quiet_clear,

    // hold lists
    output logic       o_push,
    output line_e      o_push_line,
    output hold_desc_t o_push_desc,
    output logic       o_pop,
    output line_e      o_pop_line,

    // pushes, with E and G for the sums of the output stage
    output logic                o_rec_valid,
    output record_t             o_rec,
    output logic    [SEQ_W-1:0] o_rec_expected,
    output logic    [SEQ_W-1:0] o_gap_end,
    output logic                o_free_valid,
    output line_e               o_free_line,
    output free_t               o_free,
    output logic                o_req_valid,

    // events
    output logic      o_cnt_valid,
    output line_e     o_cnt_line,
    output line_cnt_e o_cnt,
    output logic      o_timeout,
    output logic      o_drained
);

  // event classes
  logic                 is_arr;
  line_e                line;
  logic                 running;
  logic                 any_held;

  // values compared
  logic  [   SEQ_W-1:0] exp_seq;
  logic  [   SEQ_W-1:0] arr_seq;
  logic  [   SEQ_W-1:0] arr_end;
  logic  [   SEQ_W-1:0] line_end       [NUM_LINE];
  logic  [   SEQ_W-1:0] head_seq       [NUM_LINE];
  logic  [   SEQ_W-1:0] head_end       [NUM_LINE];

  // every comparison of the decision, side by side
  logic                 s_le_e;
  logic                 n_le_e;
  logic                 e_ge_x;
  logic  [NUM_LINE-1:0] l_gt_e;
  logic  [NUM_LINE-1:0] l_gt_n;
  logic  [NUM_LINE-1:0] l_gt_s;
  logic  [NUM_LINE-1:0] hs_le_e;
  logic  [NUM_LINE-1:0] hn_le_e;
  logic  [NUM_LINE-1:0] s_lt_h;
  logic  [NUM_LINE-1:0] n_lt_h;
  logic                 ha_lt_hb;
  logic                 ha_lt_lb;
  logic                 la_lt_hb;
  logic                 la_lt_lb;
  logic                 held_over;
  logic                 held_push_over;
  logic  [  HELD_W-1:0] held_push;

  // gap rules at an unchanged E
  logic  [NUM_LINE-1:0] past;
  logic  [   SEQ_W-1:0] cand           [NUM_LINE];
  logic                 cand_a_first;
  logic  [   SEQ_W-1:0] gap_seq;
  logic                 over_limit;
  logic                 gap_check;

  // heads to re-examine
  logic                 reexam_hit;
  line_e                reexam_line;
  logic                 reexam_dup;
  line_e                drain_line;
  logic                 gap_decision;

  assign is_arr = (i_src == EV_ARR_A) || (i_src == EV_ARR_B);
  assign line = (i_src == EV_ARR_B) ? LINE_B : LINE_A;
  assign running = (i_state.mode == MODE_RUN) || (i_state.mode == MODE_WAIT) ||
      (i_state.mode == MODE_RECOVER);
  assign any_held = |i_head_valid;

  assign exp_seq = i_state.expected;
  assign arr_seq = i_arr.seq;
  assign arr_end = i_arr.seq_end;

  always_comb begin
    for (int x = 0; x < NUM_LINE; x++) begin
      line_end[x] = i_state.line_end[x];
      head_seq[x] = i_head[x].seq;
      head_end[x] = i_head[x].seq_end;
    end
  end

  // comparisons
  assign s_le_e = arr_seq <= exp_seq;
  assign n_le_e = arr_end <= exp_seq;
  assign e_ge_x = exp_seq >= i_state.end_seq;

  always_comb begin
    for (int x = 0; x < NUM_LINE; x++) begin
      l_gt_e[x]  = line_end[x] > exp_seq;
      l_gt_n[x]  = line_end[x] > arr_end;
      l_gt_s[x]  = line_end[x] > arr_seq;
      hs_le_e[x] = head_seq[x] <= exp_seq;
      hn_le_e[x] = head_end[x] <= exp_seq;
      s_lt_h[x]  = arr_seq < head_seq[x];
      n_lt_h[x]  = arr_end < head_seq[x];
    end
  end

  assign ha_lt_hb = head_seq[LINE_A] < head_seq[LINE_B];
  assign ha_lt_lb = head_seq[LINE_A] < line_end[LINE_B];
  assign la_lt_hb = line_end[LINE_A] < head_seq[LINE_B];
  assign la_lt_lb = line_end[LINE_A] < line_end[LINE_B];

  assign held_push = i_state.held + HELD_W'(i_arr.cells);
  assign held_over = i_state.held > i_cfg.hold_limit;
  assign held_push_over = held_push > i_cfg.hold_limit;

  // The gap end is the smaller candidate of the lines past E. A line's candidate is its held
  // head, else its furthest end, and on an arrival's own line also the packet just held or
  // the end it raised, so each pairing has its own comparison.
  always_comb begin
    cand[LINE_A] = i_head_valid[LINE_A] ? head_seq[LINE_A] : line_end[LINE_A];
    cand[LINE_B] = i_head_valid[LINE_B] ? head_seq[LINE_B] : line_end[LINE_B];
    cand_a_first = i_head_valid[LINE_A] ?
        (i_head_valid[LINE_B] ? ha_lt_hb : ha_lt_lb) :
        (i_head_valid[LINE_B] ? la_lt_hb : la_lt_lb);
    past = l_gt_e;
    over_limit = held_over;
    if (is_arr && !i_head_valid[line]) begin
      if (i_arr.kind == ARR_DATA) begin
        // own line holds the packet now, or nothing when the store was full
        past[line] = 1'b1;
        over_limit = i_hold_room[line] ? held_push_over : held_over;
        if (i_hold_room[line]) begin
          cand[line] = arr_seq;
          cand_a_first = (line == LINE_A) ?
              (i_head_valid[LINE_B] ? s_lt_h[LINE_B] : l_gt_s[LINE_B]) :
              !(i_head_valid[LINE_A] ? s_lt_h[LINE_A] : l_gt_s[LINE_A]);
        end else if (!l_gt_n[line]) begin
          cand[line] = arr_end;
          cand_a_first = (line == LINE_A) ?
              (i_head_valid[LINE_B] ? n_lt_h[LINE_B] : l_gt_n[LINE_B]) :
              !(i_head_valid[LINE_A] ? n_lt_h[LINE_A] : l_gt_n[LINE_A]);
        end
      end else begin
        past[line] = l_gt_e[line] || !s_le_e;
        if (!l_gt_s[line]) begin
          cand[line] = arr_seq;
          cand_a_first = (line == LINE_A) ?
              (i_head_valid[LINE_B] ? s_lt_h[LINE_B] : l_gt_s[LINE_B]) :
              !(i_head_valid[LINE_A] ? s_lt_h[LINE_A] : l_gt_s[LINE_A]);
        end
      end
    end else if (is_arr && (i_arr.kind == ARR_DATA)) begin
      past[line] = 1'b1;
      over_limit = i_hold_room[line] ? held_push_over : held_over;
    end else if (is_arr) begin
      past[line] = l_gt_e[line] || !s_le_e;
    end
    if (past[LINE_A] && past[LINE_B]) begin
      gap_seq = cand_a_first ? cand[LINE_A] : cand[LINE_B];
    end else begin
      gap_seq = past[LINE_A] ? cand[LINE_A] : cand[LINE_B];
    end
  end

  // held heads at or below E, line A first
  always_comb begin
    reexam_hit  = 1'b0;
    reexam_line = LINE_A;
    if (i_head_valid[LINE_A] && hs_le_e[LINE_A]) begin
      reexam_hit = 1'b1;
    end else if (i_head_valid[LINE_B] && hs_le_e[LINE_B]) begin
      reexam_hit  = 1'b1;
      reexam_line = LINE_B;
    end
    reexam_dup = hn_le_e[reexam_line];
    drain_line = i_head_valid[LINE_A] ? LINE_A : LINE_B;
  end

  // decision
  always_comb begin
    o_state = i_state;
    o_timer_op = TIMER_KEEP;
    o_settle = 1'b0;
    o_quiet_clear = 1'b0;
    o_push = 1'b0;
    o_push_line = line;
    o_push_desc.seq = arr_seq;
    o_push_desc.seq_end = arr_end;
    o_push_desc.count = i_arr.count;
    o_push_desc.pay_bytes = i_arr.pay_bytes;
    o_push_desc.first_cell = i_arr.first_cell;
    o_push_desc.cells = i_arr.cells;
    o_pop = 1'b0;
    o_pop_line = LINE_A;
    o_rec_valid = 1'b0;
    o_rec = '0;
    o_rec.ch = i_ch;
    o_rec.session = i_state.session;
    o_rec_expected = exp_seq;
    o_gap_end = gap_seq;
    o_free_valid = 1'b0;
    o_free_line = line;
    o_free.first_cell = i_arr.first_cell;
    o_free.cells = i_arr.cells;
    o_req_valid = 1'b0;
    o_cnt_valid = 1'b0;
    o_cnt_line = line;
    o_cnt = CNT_DUPLICATE;
    o_timeout = 1'b0;
    o_drained = 1'b0;
    gap_check = 1'b0;
    gap_decision = 1'b0;

    if (is_arr) begin
      // the packet is freed unless it is forwarded or held
      o_free_valid = (i_arr.cells != '0);
      o_cnt_valid  = 1'b1;
      if (i_arr.kind == ARR_DROP) begin
        o_cnt_valid = 1'b0;
      end else if (!i_cfg.enable || i_off_req || (i_state.mode == MODE_OFF)) begin
        o_cnt = CNT_DRAIN;
      end else if ((i_state.mode == MODE_ENDED) ||
                   ((i_state.mode == MODE_ARMED) && i_arr.retx)) begin
        o_cnt = (i_arr.kind == ARR_DATA) ? CNT_DUPLICATE : CNT_CONTROL;
      end else if (i_state.mode == MODE_ARMED) begin
        // the first packet sets the session and E, and is then decided as in RUN, where
        // nothing is held and neither line is past
        o_state.session = i_arr.session;
        o_state.learned = 1'b1;
        o_state.expected = arr_seq;
        o_state.line_end[LINE_A] = arr_seq;
        o_state.line_end[LINE_B] = arr_seq;
        o_state.mode = MODE_RUN;
        o_settle = 1'b1;
        o_rec.session = i_arr.session;
        o_rec_expected = arr_seq;
        if (i_arr.kind == ARR_DATA) begin
          o_free_valid = 1'b0;
          o_cnt = CNT_RECORD;
          o_rec_valid = 1'b1;
          o_rec.rtype = REC_DATA;
          o_rec.src = rec_src_e'({1'b0, line});
          o_rec.seq = arr_seq;
          o_rec.count = i_arr.count;
          o_rec.pay_bytes = i_arr.pay_bytes;
          o_rec.first_cell = i_arr.first_cell;
          o_rec.cells = i_arr.cells;
          o_state.expected = arr_end;
          o_state.line_end[line] = arr_end;
        end else if (i_arr.kind == ARR_END) begin
          o_cnt = CNT_CONTROL;
          o_state.end_valid = 1'b1;
          o_state.end_seq = arr_seq;
          o_state.mode = MODE_ENDED;
          o_rec_valid = 1'b1;
          o_rec.rtype = REC_END;
          o_rec.seq = arr_seq;
        end else begin
          o_cnt = CNT_CONTROL;
        end
      end else if (i_arr.session != i_state.session) begin
        o_cnt = CNT_ERR_SESSION;
      end else if (i_arr.retx && (i_arr.kind != ARR_DATA)) begin
        o_cnt = CNT_CONTROL;
      end else if (i_arr.kind == ARR_HEARTBEAT || i_arr.kind == ARR_END) begin
        o_cnt = CNT_CONTROL;
        if (l_gt_s[line]) begin
          o_state.line_end[line] = line_end[line];
        end else begin
          o_state.line_end[line] = arr_seq;
        end
        if (i_arr.kind == ARR_END) begin
          o_state.end_valid = 1'b1;
          o_state.end_seq   = arr_seq;
        end
        if ((i_arr.kind == ARR_END) && s_le_e) begin
          o_rec_valid = 1'b1;
          o_rec.rtype = REC_END;
          o_rec.seq = arr_seq;
          o_state.mode = MODE_ENDED;
          o_state.pending = any_held;
          o_state.retry = '0;
          o_timer_op = TIMER_STOP;
        end else begin
          gap_check = 1'b1;
        end
      end else begin
        if (!i_arr.retx) begin
          o_state.line_end[line] = l_gt_n[line] ? line_end[line] : arr_end;
        end
        if (n_le_e || (i_arr.retx && !s_le_e)) begin
          o_cnt = CNT_DUPLICATE;
        end else if (s_le_e) begin
          // forward, and leave every gap decision and the session's end at the new E to a
          // re-examination
          o_free_valid = 1'b0;
          o_cnt = CNT_RECORD;
          o_rec_valid = 1'b1;
          o_rec.rtype = REC_DATA;
          o_rec.src = rec_src_e'({i_arr.retx, line});
          o_rec.seq = arr_seq;
          o_rec.count = i_arr.count;
          o_rec.pay_bytes = i_arr.pay_bytes;
          o_rec.first_cell = i_arr.first_cell;
          o_rec.cells = i_arr.cells;
          o_state.expected = arr_end;
          o_state.retry = '0;
          if (any_held || (|l_gt_n) || i_state.end_valid) begin
            o_state.pending = 1'b1;
            o_timer_op = (i_state.mode == MODE_RECOVER) ? TIMER_TIMEOUT : TIMER_SKEW;
          end else begin
            o_state.mode = MODE_RUN;
            o_timer_op   = TIMER_STOP;
          end
        end else if (i_hold_room[line]) begin
          o_free_valid = 1'b0;
          o_cnt_valid = 1'b0;
          o_push = 1'b1;
          o_state.held = held_push;
          gap_check = 1'b1;
        end else begin
          o_cnt = CNT_OVF_HOLD;
          gap_check = 1'b1;
        end
      end
    end else if (i_src == EV_SERVICE) begin
      o_free_line = drain_line;
      o_free.first_cell = i_head[drain_line].first_cell;
      o_free.cells = i_head[drain_line].cells;
      o_cnt_line = drain_line;
      if ((!i_cfg.enable || i_off_req) && (i_state.mode != MODE_OFF)) begin
        o_state.mode = MODE_OFF;
        o_state.pending = 1'b0;
        o_state.end_valid = 1'b0;
        o_state.end_seq = '0;
        o_state.retry = '0;
        o_timer_op = TIMER_STOP;
        o_settle = 1'b1;
        o_quiet_clear = 1'b1;
      end else if ((i_state.mode == MODE_OFF || i_state.mode == MODE_ENDED) && any_held) begin
        // drain, or the held packets of an ended session, one a decision
        o_pop = 1'b1;
        o_pop_line = drain_line;
        o_state.held = i_state.held - HELD_W'(i_head[drain_line].cells);
        o_free_valid = (i_head[drain_line].cells != '0);
        o_cnt_valid = 1'b1;
        o_cnt = (i_state.mode == MODE_OFF) ? CNT_DRAIN : CNT_DUPLICATE;
        o_drained = (i_state.mode == MODE_OFF) && !i_head_multi[drain_line] &&
            !i_head_valid[~drain_line];
      end else if ((i_state.mode == MODE_OFF) && i_cfg.enable && i_quiet && i_settled) begin
        o_state.mode = i_cfg.learn ? MODE_ARMED : MODE_RUN;
        o_state.expected = i_cfg.start;
        o_state.line_end[LINE_A] = i_cfg.start;
        o_state.line_end[LINE_B] = i_cfg.start;
        o_state.session = i_cfg.session;
        o_state.learned = 1'b0;
        o_state.end_valid = 1'b0;
        o_state.end_seq = '0;
        o_state.retry = '0;
        o_state.pending = 1'b0;
        o_timer_op = TIMER_STOP;
        o_settle = 1'b1;
      end else if (i_state.pending && running && i_state.end_valid && e_ge_x) begin
        // E has reached the session's end
        o_rec_valid = 1'b1;
        o_rec.rtype = REC_END;
        o_rec.seq = i_state.end_seq;
        o_state.mode = MODE_ENDED;
        o_state.pending = any_held;
        o_state.retry = '0;
        o_timer_op = TIMER_STOP;
      end else if (i_state.pending && running && reexam_hit) begin
        o_pop = 1'b1;
        o_pop_line = reexam_line;
        o_state.held = i_state.held - HELD_W'(i_head[reexam_line].cells);
        o_cnt_valid = 1'b1;
        o_cnt_line = reexam_line;
        o_free_line = reexam_line;
        o_free.first_cell = i_head[reexam_line].first_cell;
        o_free.cells = i_head[reexam_line].cells;
        if (reexam_dup) begin
          o_free_valid = (i_head[reexam_line].cells != '0);
          o_cnt = CNT_DUPLICATE;
        end else begin
          o_cnt = CNT_RECORD;
          o_rec_valid = 1'b1;
          o_rec.rtype = REC_DATA;
          o_rec.src = rec_src_e'({1'b0, reexam_line});
          o_rec.seq = head_seq[reexam_line];
          o_rec.count = i_head[reexam_line].count;
          o_rec.pay_bytes = i_head[reexam_line].pay_bytes;
          o_rec.first_cell = i_head[reexam_line].first_cell;
          o_rec.cells = i_head[reexam_line].cells;
          o_state.expected = head_end[reexam_line];
          o_state.retry = '0;
          o_timer_op = (i_state.mode == MODE_RECOVER) ? TIMER_TIMEOUT : TIMER_SKEW;
        end
      end else if (i_state.pending && running) begin
        o_state.pending = 1'b0;
        gap_check = 1'b1;
      end else begin
        o_state.pending = 1'b0;
      end
    end else begin
      // timer expiry, where the timer still ran out
      if (i_cfg.enable && !i_off_req && i_timer.on && i_timer.expired && !i_state.pending &&
          ((i_state.mode == MODE_WAIT) || (i_state.mode == MODE_RECOVER))) begin
        gap_decision = 1'b1;
        o_timeout = (i_state.mode == MODE_RECOVER);
        if (i_cfg.retx_en && ((i_state.mode == MODE_WAIT) || (i_state.retry < i_retx_retries))) begin
          o_req_valid = 1'b1;
          o_state.mode = MODE_RECOVER;
          o_state.retry = (i_state.mode == MODE_WAIT) ? '0 : i_state.retry + 1'b1;
          o_timer_op = TIMER_TIMEOUT;
        end else begin
          o_rec_valid = 1'b1;
          o_rec.rtype = REC_GAP;
          o_rec.seq = exp_seq;
          o_rec.lost_seq = exp_seq;
          o_state.expected = gap_seq;
          o_state.mode = MODE_WAIT;
          o_state.pending = 1'b1;
          o_state.retry = '0;
          o_timer_op = TIMER_SKEW;
        end
      end
    end

    // gap rules at an unchanged E
    if (gap_check && !o_state.pending) begin
      if (!past[LINE_A] && !past[LINE_B]) begin
        o_state.mode  = MODE_RUN;
        o_state.retry = '0;
        o_timer_op    = TIMER_STOP;
      end else if (over_limit || (past[LINE_A] && past[LINE_B] &&
                                  (i_state.mode != MODE_RECOVER) && !i_cfg.retx_en)) begin
        gap_decision = 1'b1;
        o_rec_valid = 1'b1;
        o_rec.rtype = REC_GAP;
        o_rec.seq = exp_seq;
        o_rec.lost_seq = exp_seq;
        o_state.expected = gap_seq;
        o_state.mode = MODE_WAIT;
        o_state.pending = 1'b1;
        o_state.retry = '0;
        o_timer_op = TIMER_SKEW;
      end else if (i_state.mode == MODE_RECOVER) begin
        o_timer_op = TIMER_KEEP;
      end else if (past[LINE_A] && past[LINE_B]) begin
        gap_decision = 1'b1;
        o_req_valid = 1'b1;
        o_state.mode = MODE_RECOVER;
        o_state.retry = '0;
        o_timer_op = TIMER_TIMEOUT;
      end else begin
        o_state.mode = MODE_WAIT;
        o_timer_op   = (i_state.mode == MODE_WAIT) ? TIMER_KEEP : TIMER_SKEW;
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{i_arr.ch, i_cfg.group_ip, i_cfg.group_port, i_cfg.server_ip,
                         i_cfg.server_port};

  // Every gap decision has G above E, and none is taken while a re-examination is pending,
  // other than by the re-examination that finds every head above E.
  a_gap_above :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && gap_decision |-> gap_seq > exp_seq);
  a_gap_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && gap_decision |-> !i_state.pending || ((i_src == EV_SERVICE) && !reexam_hit));

  // E never decreases while the channel runs
  a_e_grows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && running && (o_state.mode != MODE_OFF) |-> o_state.expected >= exp_seq);

  // one list change, a pop only of a held head
  a_one_list_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(o_push && o_pop));
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && o_pop |-> i_head_valid[o_pop_line]);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && o_push |-> i_hold_room[o_push_line]);

  // held heads lie above E unless a re-examination is pending
  a_heads_above :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && running && !i_state.pending |->
      (!i_head_valid[LINE_A] || !hs_le_e[LINE_A]) && (!i_head_valid[LINE_B] || !hs_le_e[LINE_B]));

  // a line past E has a timer or a pending re-examination
  a_past_timed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && running && (|l_gt_e) |->
      i_state.pending || (i_state.mode == MODE_WAIT) || (i_state.mode == MODE_RECOVER));

endmodule
