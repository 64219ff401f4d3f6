module bnt_feed_seq
  import bnt_feed_pkg::*;
  import bnt_feed_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // settings
    input global_cfg_t i_global,
    input ch_cfg_t     i_ch_cfg[NUM_CH],

    // arrivals of both lines
    input  logic     i_arr_valid[NUM_LINE],
    output logic     o_arr_ready[NUM_LINE],
    input  arrival_t i_arr      [NUM_LINE],

    // channel state seen by the lines and the registers
    output ch_view_t   o_ch_view  [NUM_CH],
    output ch_status_t o_ch_status[NUM_CH],

    // packets to free
    output logic  o_free_valid[NUM_LINE],
    input  logic  i_free_ready[NUM_LINE],
    output free_t o_free      [NUM_LINE],

    // records
    output logic    o_rec_valid,
    input  logic    i_rec_ready,
    output record_t o_rec,

    // retransmission requests
    output logic      o_req_valid,
    input  logic      i_req_ready,
    output retx_req_t o_req,

    // events
    output logic [  LINE_CNT-1:0] o_cnt_ev   [NUM_LINE],
    output logic [GLOBAL_CNT-1:0] o_gcnt_ev,
    output logic                  o_drained,
    output logic [HOLD_CNT_W-1:0] o_hold_free[NUM_LINE]
);

  localparam int REC_W = $bits(record_t);
  localparam int REQ_W = $bits(retx_req_t);
  localparam int FREE_W = $bits(free_t);

  // channel state
  ch_state_t                    state_r            [  NUM_CH];
  logic        [    NUM_CH-1:0] timer_on;
  logic        [    NUM_CH-1:0] timer_expired;
  logic        [    NUM_CH-1:0] settled;
  logic        [    NUM_CH-1:0] quiet;
  logic        [    NUM_CH-1:0] held_any;
  logic        [    NUM_CH-1:0] off_req_r;
  logic        [    NUM_CH-1:0] off_req_nxt;

  // hold stores
  logic        [HOLD_CNT_W-1:0] hold_count         [NUM_LINE] [NUM_CH];
  logic        [HOLD_CNT_W-1:0] hold_free          [NUM_LINE];
  hold_desc_t                   hold_rd_desc       [NUM_LINE];

  // pick
  logic        [    NUM_CH-1:0] service_want;
  logic        [    NUM_CH-1:0] timer_want;
  logic        [    NUM_CH-1:0] service_req_r;
  logic        [    NUM_CH-1:0] timer_req_r;
  logic        [   NUM_SRC-1:0] src_req;
  logic        [   NUM_SRC-1:0] src_take;
  logic        [   NUM_SRC-1:0] src_gnt;
  logic                         pick;
  logic        [           1:0] pick_src_idx;
  ev_src_e                      pick_src;
  logic        [      CH_W-1:0] pick_ch;
  logic        [    NUM_CH-1:0] service_gnt;
  logic                         service_any;
  logic        [      CH_W-1:0] service_ch;
  logic        [    NUM_CH-1:0] timer_gnt;
  logic                         timer_any;
  logic        [      CH_W-1:0] timer_ch;
  logic                         pick_same;
  arrival_t                     pick_arr;
  logic                         rec_room;
  logic                         req_room;
  logic        [  NUM_LINE-1:0] free_room;

  // arrivals that push no record
  logic        [  NUM_LINE-1:0] arr_waited_r;
  logic        [  NUM_LINE-1:0] arr_dup;
  logic        [  NUM_LINE-1:0] arr_held;
  logic        [  NUM_LINE-1:0] arr_dup_r;
  logic        [  NUM_LINE-1:0] arr_held_r;
  logic        [  NUM_LINE-1:0] arr_decide_hazard;
  logic        [  NUM_LINE-1:0] arr_no_record;
  logic                         pick_no_record;

  // decide stage
  logic                         dec_valid_r;
  ev_src_e                      dec_src_r;
  logic        [      CH_W-1:0] dec_ch_r;
  arrival_t                     dec_arr_r;
  ch_state_t                    dec_state_r;
  timer_view_t                  dec_timer_r;
  logic                         dec_settled_r;
  logic                         dec_quiet_r;
  ch_cfg_t                      dec_cfg_r;
  logic                         dec_off_req_r;
  logic                         dec_same_r;
  logic                         dec_no_record_r;
  logic        [  NUM_LINE-1:0] dec_free_r;

  // what the previous decision wrote
  ch_state_t                    last_state_r;
  logic                         last_timer_set_r;
  timer_view_t                  last_timer_r;
  logic                         last_settle_r;
  logic                         last_quiet_clear_r;
  hold_desc_t                   last_head_r        [NUM_LINE];
  logic        [  NUM_LINE-1:0] use_last_r;

  // decision inputs after the bypass
  ch_state_t                    state_in;
  timer_view_t                  timer_in;
  logic                         settled_in;
  logic                         quiet_in;
  logic        [  NUM_LINE-1:0] head_valid;
  logic        [  NUM_LINE-1:0] head_multi;
  logic        [  NUM_LINE-1:0] hold_room;
  hold_desc_t                   head_in            [NUM_LINE];
  hold_desc_t                   head_after         [NUM_LINE];

  // decision outputs
  ch_state_t                    state_out;
  timer_op_e                    timer_op;
  timer_view_t                  timer_out;
  logic                         settle;
  logic                         quiet_clear;
  logic                         push;
  line_e                        push_line;
  hold_desc_t                   push_desc;
  logic                         pop;
  line_e                        pop_line;
  logic                         rec_valid;
  record_t                      rec;
  logic        [     SEQ_W-1:0] rec_expected;
  logic        [     SEQ_W-1:0] gap_end;
  logic                         free_valid;
  line_e                        free_line;
  free_t                        free_pkt;
  logic                         req_valid;
  logic                         cnt_valid;
  line_e                        cnt_line;
  line_cnt_e                    cnt;
  logic                         timeout;
  logic                         drained;

  // output stage
  logic                         out_rec_valid_r;
  record_t                      out_rec_r;
  logic        [     SEQ_W-1:0] out_expected_r;
  logic        [     SEQ_W-1:0] out_gap_end_r;
  logic                         out_req_valid_r;
  retx_req_t                    out_req_r;
  logic        [  NUM_LINE-1:0] out_free_valid_r;
  free_t                        out_free_r         [NUM_LINE];
  logic        [  LINE_CNT-1:0] out_cnt_r          [NUM_LINE];
  logic        [GLOBAL_CNT-1:0] out_gcnt_r;
  logic                         out_drained_r;
  logic        [     SEQ_W-1:0] out_diff;
  logic        [ MSG_CNT_W-1:0] max_count;
  record_t                      rec_push;
  retx_req_t                    req_push;

  // output queues
  logic                         rec_in_ready;
  logic        [ OUT_CNT_W-1:0] rec_count;
  logic                         req_in_ready;
  logic        [ OUT_CNT_W-1:0] req_count;
  logic        [  NUM_LINE-1:0] free_in_ready;
  logic        [ OUT_CNT_W-1:0] free_count         [NUM_LINE];
  logic        [     REC_W-1:0] rec_data;
  logic        [     REQ_W-1:0] req_data;
  logic        [    FREE_W-1:0] free_data          [NUM_LINE];
  logic                         unused_rec_full;
  logic                         unused_rec_empty;
  logic                         unused_req_full;
  logic                         unused_req_empty;
  logic        [  NUM_LINE-1:0] unused_free_full;
  logic        [  NUM_LINE-1:0] unused_free_empty;

  // held packets of each channel
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      held_any[c] = (hold_count[LINE_A][c] != '0) || (hold_count[LINE_B][c] != '0);
    end
  end

  // Channels that want a service event or a timer expiry, picked from registers one cycle
  // old. A decision that finds its reason gone does nothing.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      service_want[c] = state_r[c].pending ||
          ((!i_ch_cfg[c].enable || off_req_r[c]) && (state_r[c].mode != MODE_OFF)) ||
          ((state_r[c].mode == MODE_OFF) && held_any[c]) ||
          ((state_r[c].mode == MODE_ENDED) && held_any[c]) ||
          (i_ch_cfg[c].enable && (state_r[c].mode == MODE_OFF) && quiet[c] && settled[c]);
      timer_want[c] = timer_expired[c] && !state_r[c].pending && i_ch_cfg[c].enable &&
          !off_req_r[c] &&
          ((state_r[c].mode == MODE_WAIT) || (state_r[c].mode == MODE_RECOVER));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      service_req_r <= '0;
      timer_req_r   <= '0;
    end else begin
      service_req_r <= service_want;
      timer_req_r   <= timer_want;
    end
  end

  // Arrivals that push no record or request, classed from the registers a cycle ahead. A
  // duplicate (N <= E) stays one while the channel runs, because E only grows and no decision
  // can arm the channel again within two cycles. A packet above E of a channel with a
  // re-examination pending is held or freed, which holds only while no decision that may
  // move E is in flight on the channel, so that class is dropped on such a decision. Every
  // other arrival may push a record. A session mismatch pushes nothing, so it is not compared.
  always_comb begin
    for (int l = 0; l < NUM_LINE; l++) begin
      mode_e             arr_mode;
      logic  [SEQ_W-1:0] arr_expected;
      logic              arr_pending;
      logic              arr_data;
      arr_mode = state_r[i_arr[l].ch].mode;
      arr_expected = state_r[i_arr[l].ch].expected;
      arr_pending = state_r[i_arr[l].ch].pending;
      arr_data = ((arr_mode == MODE_RUN) || (arr_mode == MODE_WAIT) ||
                  (arr_mode == MODE_RECOVER)) && (i_arr[l].kind == ARR_DATA);
      arr_decide_hazard[l] = dec_valid_r && !dec_no_record_r && (dec_ch_r == i_arr[l].ch);
      arr_dup[l] = (i_arr[l].kind == ARR_DROP) || (arr_mode == MODE_ENDED) ||
          (arr_data && (i_arr[l].seq_end <= arr_expected));
      arr_held[l] = arr_data && arr_pending && (i_arr[l].seq > arr_expected) &&
          !arr_decide_hazard[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_waited_r <= '0;
      arr_dup_r <= '0;
      arr_held_r <= '0;
    end else begin
      for (int l = 0; l < NUM_LINE; l++) begin
        arr_waited_r[l] <= i_arr_valid[l] && !o_arr_ready[l];
        arr_dup_r[l] <= arr_dup[l];
        arr_held_r[l] <= arr_held[l];
      end
    end
  end

  // the class holds for the offer that waited since it was made
  always_comb begin
    for (int l = 0; l < NUM_LINE; l++) begin
      arr_no_record[l] = arr_waited_r[l] && (arr_dup_r[l] || (arr_held_r[l] && !arr_decide_hazard[l]));
    end
  end

  // room for the pushes that each decision in flight may make and for the one picked now
  assign rec_room = (OUT_CNT_W'(rec_count) + OUT_CNT_W'(out_rec_valid_r) +
                     OUT_CNT_W'(dec_valid_r && !dec_no_record_r)) < OUT_CNT_W'(OUT_DEPTH);
  assign req_room = (OUT_CNT_W'(req_count) + OUT_CNT_W'(out_req_valid_r) +
                     OUT_CNT_W'(dec_valid_r && !dec_no_record_r)) < OUT_CNT_W'(OUT_DEPTH);
  always_comb begin
    for (int l = 0; l < NUM_LINE; l++) begin
      free_room[l] = (OUT_CNT_W'(free_count[l]) + OUT_CNT_W'(out_free_valid_r[l]) +
                      OUT_CNT_W'(dec_valid_r && dec_free_r[l])) < OUT_CNT_W'(OUT_DEPTH);
    end
  end

  // event pick, each source with room for the pushes of its class
  assign src_req[EV_ARR_A] = i_arr_valid[LINE_A];
  assign src_req[EV_ARR_B] = i_arr_valid[LINE_B];
  assign src_req[EV_SERVICE] = |service_req_r;
  assign src_req[EV_TIMER] = |timer_req_r;
  assign src_take[EV_ARR_A] = src_req[EV_ARR_A] && free_room[LINE_A] &&
      (arr_no_record[LINE_A] || (rec_room && req_room));
  assign src_take[EV_ARR_B] = src_req[EV_ARR_B] && free_room[LINE_B] &&
      (arr_no_record[LINE_B] || (rec_room && req_room));
  assign src_take[EV_SERVICE] = src_req[EV_SERVICE] && rec_room && req_room && (&free_room);
  assign src_take[EV_TIMER] = src_req[EV_TIMER] && rec_room && req_room;

  bnt_rr_arb #(
      .N(NUM_SRC)
  ) u_src_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (src_take),
      .i_advance  (pick),
      .o_gnt      (src_gnt),
      .o_gnt_valid(pick),
      .o_gnt_idx  (pick_src_idx)
  );

  bnt_rr_arb #(
      .N(NUM_CH)
  ) u_service_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (service_req_r),
      .i_advance  (src_gnt[EV_SERVICE]),
      .o_gnt      (service_gnt),
      .o_gnt_valid(service_any),
      .o_gnt_idx  (service_ch)
  );

  bnt_rr_arb #(
      .N(NUM_CH)
  ) u_timer_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (timer_req_r),
      .i_advance  (src_gnt[EV_TIMER]),
      .o_gnt      (timer_gnt),
      .o_gnt_valid(timer_any),
      .o_gnt_idx  (timer_ch)
  );

  assign pick_src = ev_src_e'(pick_src_idx);
  assign pick_no_record = (src_gnt[EV_ARR_A] && arr_no_record[LINE_A]) ||
      (src_gnt[EV_ARR_B] && arr_no_record[LINE_B]);
  assign pick_arr = src_gnt[EV_ARR_B] ? i_arr[LINE_B] : i_arr[LINE_A];

  always_comb begin
    pick_ch = '0;
    if (src_gnt[EV_ARR_A]) pick_ch = pick_ch | i_arr[LINE_A].ch;
    if (src_gnt[EV_ARR_B]) pick_ch = pick_ch | i_arr[LINE_B].ch;
    if (src_gnt[EV_SERVICE]) pick_ch = pick_ch | service_ch;
    if (src_gnt[EV_TIMER]) pick_ch = pick_ch | timer_ch;
  end

  assign o_arr_ready[LINE_A] = src_gnt[EV_ARR_A];
  assign o_arr_ready[LINE_B] = src_gnt[EV_ARR_B];

  // The head read of a channel that is deciding now fetches the entry behind each head,
  // because that is the head if the decision pops it. An unpopped head is then taken from
  // the decision's own registers.
  assign pick_same = dec_valid_r && (dec_ch_r == pick_ch);

  for (genvar l = 0; l < NUM_LINE; l++) begin : g_hold
    bnt_feed_seq_hold u_hold (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_rd_valid  (pick),
        .i_rd_ch     (pick_ch),
        .i_rd_next   (pick_same),
        .o_rd_desc   (hold_rd_desc[l]),
        .i_push      (dec_valid_r && push && (push_line == line_e'(l))),
        .i_push_ch   (dec_ch_r),
        .i_push_desc (push_desc),
        .i_pop       (dec_valid_r && pop && (pop_line == line_e'(l))),
        .i_pop_ch    (dec_ch_r),
        .o_count     (hold_count[l]),
        .o_free_count(hold_free[l])
    );
  end

  bnt_feed_seq_timer u_timer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_skew_window (i_global.skew_window),
      .i_retx_timeout(i_global.retx_timeout),
      .i_valid       (dec_valid_r),
      .i_ch          (dec_ch_r),
      .i_op          (timer_op),
      .i_settle      (settle),
      .i_quiet_clear (quiet_clear),
      .i_arr_valid   (i_arr_valid),
      .o_on          (timer_on),
      .o_expired     (timer_expired),
      .o_settled     (settled),
      .o_quiet       (quiet)
  );

  // channel state of the pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r     <= 1'b0;
      dec_same_r      <= 1'b0;
      dec_no_record_r <= 1'b0;
      dec_free_r      <= '0;
    end else begin
      dec_valid_r        <= pick;
      dec_same_r         <= pick && pick_same;
      dec_no_record_r    <= pick && pick_no_record;
      dec_free_r[LINE_A] <= src_gnt[EV_ARR_A] || src_gnt[EV_SERVICE];
      dec_free_r[LINE_B] <= src_gnt[EV_ARR_B] || src_gnt[EV_SERVICE];
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      dec_src_r           <= pick_src;
      dec_ch_r            <= pick_ch;
      dec_arr_r           <= pick_arr;
      dec_state_r         <= state_r[pick_ch];
      dec_timer_r.on      <= timer_on[pick_ch];
      dec_timer_r.expired <= timer_expired[pick_ch];
      dec_settled_r       <= settled[pick_ch];
      dec_quiet_r         <= quiet[pick_ch];
      dec_cfg_r           <= i_ch_cfg[pick_ch];
      dec_off_req_r       <= off_req_r[pick_ch];
    end
  end

  // bypass from the previous decision
  assign state_in   = dec_same_r ? last_state_r : dec_state_r;
  assign timer_in   = (dec_same_r && last_timer_set_r) ? last_timer_r : dec_timer_r;
  assign settled_in = dec_settled_r && !(dec_same_r && last_settle_r);
  assign quiet_in   = dec_quiet_r && !(dec_same_r && last_quiet_clear_r);

  always_comb begin
    for (int l = 0; l < NUM_LINE; l++) begin
      head_valid[l] = (hold_count[l][dec_ch_r] != '0);
      head_multi[l] = (hold_count[l][dec_ch_r] > HOLD_CNT_W'(1));
      hold_room[l]  = (hold_free[l] != '0);
      head_in[l]    = use_last_r[l] ? last_head_r[l] : hold_rd_desc[l];
    end
  end

  bnt_feed_seq_decide u_decide (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (dec_valid_r),
      .i_src         (dec_src_r),
      .i_ch          (dec_ch_r),
      .i_arr         (dec_arr_r),
      .i_state       (state_in),
      .i_timer       (timer_in),
      .i_settled     (settled_in),
      .i_quiet       (quiet_in),
      .i_head_valid  (head_valid),
      .i_head_multi  (head_multi),
      .i_head        (head_in),
      .i_hold_room   (hold_room),
      .i_cfg         (dec_cfg_r),
      .i_off_req     (dec_off_req_r),
      .i_retx_retries(i_global.retx_retries),
      .o_state       (state_out),
      .o_timer_op    (timer_op),
      .o_settle      (settle),
      .o_quiet_clear (quiet_clear),
      .o_push        (push),
      .o_push_line   (push_line),
      .o_push_desc   (push_desc),
      .o_pop         (pop),
      .o_pop_line    (pop_line),
      .o_rec_valid   (rec_valid),
      .o_rec         (rec),
      .o_rec_expected(rec_expected),
      .o_gap_end     (gap_end),
      .o_free_valid  (free_valid),
      .o_free_line   (free_line),
      .o_free        (free_pkt),
      .o_req_valid   (req_valid),
      .o_cnt_valid   (cnt_valid),
      .o_cnt_line    (cnt_line),
      .o_cnt         (cnt),
      .o_timeout     (timeout),
      .o_drained     (drained)
  );

  // state written back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        state_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (dec_valid_r && (dec_ch_r == CH_W'(c))) begin
          state_r[c] <= state_out;
        end
      end
    end
  end

  // An ENABLE clear is kept until a decision turns the channel off, so that a clear and set
  // while the sequencer is held by a full queue still turn the channel off and arm it again.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      off_req_nxt[c] = off_req_r[c] || (!i_ch_cfg[c].enable && (state_r[c].mode != MODE_OFF));
      if (dec_valid_r && (dec_ch_r == CH_W'(c)) && (state_out.mode == MODE_OFF)) begin
        off_req_nxt[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_req_r <= '0;
    end else begin
      off_req_r <= off_req_nxt;
    end
  end

  // timer as the next decision sees it
  always_comb begin
    timer_out = timer_in;
    if (timer_op == TIMER_STOP) begin
      timer_out = '0;
    end else if (timer_op != TIMER_KEEP) begin
      timer_out.on = 1'b1;
      timer_out.expired = 1'b0;
    end
  end

  // heads after the decision
  always_comb begin
    for (int l = 0; l < NUM_LINE; l++) begin
      head_after[l] = head_in[l];
      if (push && (push_line == line_e'(l)) && !head_valid[l]) begin
        head_after[l] = push_desc;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    last_state_r <= state_out;
    last_timer_set_r <= (timer_op != TIMER_KEEP);
    last_timer_r <= timer_out;
    last_settle_r <= settle;
    last_quiet_clear_r <= quiet_clear;
    for (int l = 0; l < NUM_LINE; l++) begin
      last_head_r[l] <= head_after[l];
      use_last_r[l]  <= pick && pick_same && !(pop && (pop_line == line_e'(l)));
    end
  end

  // output stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_rec_valid_r  <= 1'b0;
      out_req_valid_r  <= 1'b0;
      out_free_valid_r <= '0;
      out_gcnt_r       <= '0;
      out_drained_r    <= 1'b0;
      for (int l = 0; l < NUM_LINE; l++) begin
        out_cnt_r[l] <= '0;
      end
    end else begin
      out_rec_valid_r <= dec_valid_r && rec_valid;
      out_req_valid_r <= dec_valid_r && req_valid;
      for (int l = 0; l < NUM_LINE; l++) begin
        out_free_valid_r[l] <= dec_valid_r && free_valid && (free_line == line_e'(l));
        out_cnt_r[l] <= '0;
        if (dec_valid_r && cnt_valid && (cnt_line == line_e'(l))) begin
          out_cnt_r[l][cnt] <= 1'b1;
        end
      end
      out_gcnt_r <= '0;
      out_gcnt_r[CNT_RETX_TIMEOUT] <= dec_valid_r && timeout;
      out_gcnt_r[CNT_SEQ_STALL] <= (|src_req) && !(|src_take);
      out_drained_r <= dec_valid_r && drained;
    end
  end

  always_ff @(posedge i_clk) begin
    out_rec_r         <= rec;
    out_expected_r    <= rec_expected;
    out_gap_end_r     <= gap_end;
    out_req_r.ch      <= dec_ch_r;
    out_req_r.session <= state_in.session;
    out_req_r.seq     <= rec_expected;
    out_req_r.count   <= '0;
    for (int l = 0; l < NUM_LINE; l++) begin
      out_free_r[l] <= free_pkt;
    end
  end

  // lost count, skip and request size, off the decision loop
  assign out_diff  = out_gap_end_r - out_expected_r;
  assign max_count = (i_global.retx_max_count == '0) ? MSG_CNT_W'(1) : i_global.retx_max_count;

  always_comb begin
    rec_push = out_rec_r;
    if (out_rec_r.rtype == REC_DATA) begin
      rec_push.skip = out_expected_r[MSG_CNT_W-1:0] - out_rec_r.seq[MSG_CNT_W-1:0];
    end
    if (out_rec_r.rtype == REC_GAP) begin
      rec_push.lost_count = out_diff;
    end
    req_push = out_req_r;
    if ((out_diff[SEQ_W-1:MSG_CNT_W] != '0) || (out_diff[MSG_CNT_W-1:0] > max_count)) begin
      req_push.count = max_count;
    end else begin
      req_push.count = out_diff[MSG_CNT_W-1:0];
    end
  end

  // output queues
  bnt_fifo #(
      .WIDTH(REC_W),
      .DEPTH(OUT_DEPTH)
  ) u_rec_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (out_rec_valid_r),
      .o_in_ready (rec_in_ready),
      .i_in_data  (rec_push),
      .o_out_valid(o_rec_valid),
      .i_out_ready(i_rec_ready),
      .o_out_data (rec_data),
      .o_count    (rec_count),
      .o_full     (unused_rec_full),
      .o_empty    (unused_rec_empty)
  );

  assign o_rec = rec_data;

  bnt_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(OUT_DEPTH)
  ) u_req_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (out_req_valid_r),
      .o_in_ready (req_in_ready),
      .i_in_data  (req_push),
      .o_out_valid(o_req_valid),
      .i_out_ready(i_req_ready),
      .o_out_data (req_data),
      .o_count    (req_count),
      .o_full     (unused_req_full),
      .o_empty    (unused_req_empty)
  );

  assign o_req = req_data;

  for (genvar l = 0; l < NUM_LINE; l++) begin : g_free_q
    bnt_fifo #(
        .WIDTH(FREE_W),
        .DEPTH(OUT_DEPTH)
    ) u_free_q (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_in_valid (out_free_valid_r[l]),
        .o_in_ready (free_in_ready[l]),
        .i_in_data  (out_free_r[l]),
        .o_out_valid(o_free_valid[l]),
        .i_out_ready(i_free_ready[l]),
        .o_out_data (free_data[l]),
        .o_count    (free_count[l]),
        .o_full     (unused_free_full[l]),
        .o_empty    (unused_free_empty[l])
    );

    assign o_free[l] = free_data[l];
  end

  assign o_cnt_ev = out_cnt_r;
  assign o_gcnt_ev = out_gcnt_r;
  assign o_drained = out_drained_r;
  assign o_hold_free = hold_free;

  // channel view and status
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      o_ch_view[c].accept = (state_r[c].mode == MODE_ARMED) || (state_r[c].mode == MODE_RUN) ||
          (state_r[c].mode == MODE_WAIT) || (state_r[c].mode == MODE_RECOVER);
      o_ch_view[c].learn_any = (state_r[c].mode == MODE_ARMED);
      o_ch_view[c].dup_check = settled[c] && ((state_r[c].mode == MODE_RUN) ||
          (state_r[c].mode == MODE_WAIT) || (state_r[c].mode == MODE_RECOVER));
      o_ch_view[c].session = state_r[c].session;
      o_ch_view[c].expected = state_r[c].expected;
      o_ch_status[c].mode = state_r[c].mode;
      o_ch_status[c].draining = (state_r[c].mode == MODE_OFF) && held_any[c];
      o_ch_status[c].learned = state_r[c].learned;
      o_ch_status[c].held = state_r[c].held;
      o_ch_status[c].expected = state_r[c].expected;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{service_gnt, service_any, timer_gnt, timer_any, i_global.own_mac,
                         i_global.own_ip, i_global.own_port, i_global.gw_mac};

  // one decision a cycle, from a source that asked
  a_pick_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(src_gnt));
  a_pick_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> (src_gnt & ~src_take) == '0);

  // every push of a decision was counted in the room of its pick
  a_rec_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_valid_r && (rec_valid || req_valid) |-> !dec_no_record_r);
  a_free_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_valid_r && free_valid |-> dec_free_r[free_line]);

  // an arrival classed as pushing no record leaves E, the mode and the pending flag alone
  a_no_record_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_valid_r && dec_no_record_r |->
      (state_out.expected == state_in.expected) && (state_out.mode == state_in.mode) &&
      (state_out.pending == state_in.pending) && (timer_op == TIMER_KEEP));

  // an arrival that pushes no record waits for no record or request room
  for (genvar l = 0; l < NUM_LINE; l++) begin : g_class_check
    a_no_record_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arr_valid[l] && arr_no_record[l] && free_room[l] |-> pick);
  end

  // arrival handshake
  for (genvar l = 0; l < NUM_LINE; l++) begin : g_arr_check
    logic     arr_valid;
    logic     arr_ready;
    arrival_t arr;
    logic     arr_wait_r;
    arrival_t arr_r;
    assign arr_valid = i_arr_valid[l];
    assign arr_ready = o_arr_ready[l];
    assign arr = i_arr[l];

    // the offer of the previous cycle, kept in registers for the check
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        arr_wait_r <= 1'b0;
      end else begin
        arr_wait_r <= arr_valid && !arr_ready;
      end
    end

    always_ff @(posedge i_clk) begin
      arr_r <= arr;
    end

    a_arr_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) arr_ready |-> arr_valid);
    a_arr_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      arr_wait_r |-> arr_valid && (arr == arr_r));
    a_free_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_free_valid_r[l] |-> free_in_ready[l]);
  end

  // the queues take every push they were picked for
  a_rec_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_rec_valid_r |-> rec_in_ready);
  a_req_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_req_valid_r |-> req_in_ready);

  // the bypass holds the state of the channel
  a_same_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_valid_r && dec_same_r |-> $past(
      dec_valid_r
  ) && ($past(
      dec_ch_r
  ) == dec_ch_r));

  // E never decreases while a channel runs
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch_check
    logic             running;
    logic [SEQ_W-1:0] expected;
    logic             running_r;
    logic [SEQ_W-1:0] expected_r;
    assign running = (state_r[c].mode == MODE_RUN) || (state_r[c].mode == MODE_WAIT) ||
        (state_r[c].mode == MODE_RECOVER);
    assign expected = state_r[c].expected;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        running_r <= 1'b0;
      end else begin
        running_r <= running;
      end
    end

    always_ff @(posedge i_clk) begin
      expected_r <= expected;
    end

    a_e_grows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      running && running_r |-> expected >= expected_r);
  end

endmodule
