module bnt_feed_cov
  import bnt_feed_pkg::*;
  import bnt_feed_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // lines
    input logic [NUM_LINE-1:0]             i_rx_valid,
    input logic [NUM_LINE-1:0][DATA_W-1:0] i_rx_data,
    input logic [NUM_LINE-1:0][KEEP_W-1:0] i_rx_keep,
    input logic [NUM_LINE-1:0]             i_rx_last,

    // records and requests
    input logic              i_rec_tvalid,
    input logic              i_rec_tready,
    input logic [DATA_W-1:0] i_rec_tdata,
    input logic [KEEP_W-1:0] i_rec_tkeep,
    input logic              i_rec_tlast,
    input logic              i_tx_tvalid,
    input logic              i_tx_tready,

    // events and room between the units
    input logic [  LINE_CNT-1:0] i_rx_cnt_ev    [NUM_LINE],
    input logic [  LINE_CNT-1:0] i_seq_cnt_ev   [NUM_LINE],
    input logic [GLOBAL_CNT-1:0] i_gcnt_ev,
    input logic [ SUB_CNT_W-1:0] i_avail        [NUM_LINE][NUM_SUB],
    input logic [HOLD_CNT_W-1:0] i_hold_free    [NUM_LINE],
    input logic                  i_seq_rec_valid,
    input logic                  i_seq_rec_ready,

    // the sequencer's decision, at the decide step's ports
    input logic                    i_dec_valid,
    input ev_src_e                 i_dec_src,
    input arr_kind_e               i_dec_kind,
    input logic                    i_dec_retx,
    input mode_e                   i_dec_mode,
    input logic                    i_dec_pending,
    input logic      [RETRY_W-1:0] i_dec_retry,
    input logic      [ HELD_W-1:0] i_dec_hold_limit,
    input mode_e                   i_dec_next_mode,
    input logic      [ HELD_W-1:0] i_dec_next_held,
    input logic                    i_dec_push,
    input logic                    i_dec_pop,
    input logic                    i_dec_rec_valid,
    input rec_type_e               i_dec_rec_type,
    input logic                    i_dec_req_valid,
    input logic                    i_dec_cnt_valid,
    input line_cnt_e               i_dec_cnt
);

  localparam int BYTE_W = 8;
  localparam int SHAPE_DEPTH = 8;
  localparam int SHAPE_PTR_W = $clog2(SHAPE_DEPTH);
  localparam int FRAME_BYTES_W = 16;
  localparam int BEATS_W = 6;

  typedef enum logic [1:0] {
    IHL_PLAIN   = 2'd0,
    IHL_OPTIONS = 2'd1,
    IHL_LARGEST = 2'd2,
    IHL_BAD     = 2'd3
  } ihl_class_e;

  typedef enum logic [1:0] {
    BEATS_ONE  = 2'd0,
    BEATS_TWO  = 2'd1,
    BEATS_MORE = 2'd2
  } beats_e;

  // a frame as its headers show it at the port
  typedef struct packed {
    logic                   vlan;
    ihl_class_e             ihl;
    logic [BEAT_OFFS_W+1:0] start;
    logic                   payload;
    logic                   last_within;
    beats_e                 beats;
    logic                   padded;
  } shape_t;

  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // frames of each line, parsed at the port and paired with their outcome
  logic   frame_end[NUM_LINE];
  logic   outcome  [NUM_LINE];
  logic   admitted [NUM_LINE];
  shape_t shape_out[NUM_LINE];

  for (genvar l = 0; l < NUM_LINE; l++) begin : g_line
    logic                       sync_r;
    logic                       mid_r;
    logic                       first;
    logic   [      BEATS_W-1:0] beats_r;
    logic   [      BEATS_W-1:0] beats;
    shape_t                     shape_r;
    shape_t                     shape_first;
    shape_t                     shape;
    shape_t                     shape_end;
    logic   [FRAME_BYTES_W-1:0] head_end_r;
    logic   [FRAME_BYTES_W-1:0] head_end_first;
    logic   [FRAME_BYTES_W-1:0] head_end;
    logic   [FRAME_BYTES_W-1:0] frame_bytes;
    shape_t                     queue          [SHAPE_DEPTH];
    logic   [  SHAPE_PTR_W-1:0] wr_r;
    logic   [  SHAPE_PTR_W-1:0] rd_r;
    logic   [    SHAPE_PTR_W:0] used_r;

    // the first beat's headers
    logic   [       BYTE_W-1:0] bytes          [ BEAT_BYTES];
    logic                       ipv4;
    logic   [  BEAT_OFFS_W-1:0] hdr_at;
    logic   [       BYTE_W-1:0] ver_ihl;
    logic   [             15:0] total;
    logic   [             15:0] pay;
    logic   [             15:0] pay_end;
    logic   [             15:0] last_cell;

    always_comb begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        bytes[b] = i_rx_data[l][BYTE_W*b+:BYTE_W];
      end
    end

    assign first = i_rx_valid[l] && sync_r && !mid_r;

    always_comb begin
      shape_first = '0;
      ipv4 = 1'b0;
      hdr_at = BEAT_OFFS_W'(ETH_HDR_BYTES);
      if ({bytes[12], bytes[13]} == 16'h0800) begin
        ipv4 = 1'b1;
      end else if (({bytes[12], bytes[13]} == 16'h8100) && ({bytes[16], bytes[17]} == 16'h0800)) begin
        ipv4 = 1'b1;
        hdr_at = BEAT_OFFS_W'(ETH_HDR_BYTES + VLAN_BYTES);
        shape_first.vlan = 1'b1;
      end
      ver_ihl = bytes[hdr_at];
      total   = {bytes[hdr_at+2], bytes[hdr_at+3]};
      if (!ipv4 || (ver_ihl[7:4] != 4'd4) || (ver_ihl[3:0] < 4'd5)) begin
        shape_first.ihl = IHL_BAD;
      end else if (ver_ihl[3:0] == 4'd5) begin
        shape_first.ihl = IHL_PLAIN;
      end else if (ver_ihl[3:0] == 4'd15) begin
        shape_first.ihl = IHL_LARGEST;
      end else begin
        shape_first.ihl = IHL_OPTIONS;
      end
      shape_first.start = (BEAT_OFFS_W + 2)'(hdr_at) + (BEAT_OFFS_W + 2)'({ver_ihl[3:0], 2'b00}) +
          (BEAT_OFFS_W + 2)'(IPV4_MIN_HDR_BYTES + UDP_HDR_BYTES);
      pay = total - 16'({ver_ihl[3:0], 2'b00}) - 16'(UDP_HDR_BYTES + MOLD_HDR_BYTES);
      shape_first.payload = (total > 16'({ver_ihl[3:0], 2'b00}) + 16'(UDP_HDR_BYTES + MOLD_HDR_BYTES));
      pay_end = 16'(shape_first.start) + pay - 1'b1;
      last_cell = 16'(shape_first.start) + ((pay - 1'b1) & ~16'(CELL_BYTES - 1));
      shape_first.last_within = (last_cell >> BEAT_OFFS_W) == (pay_end >> BEAT_OFFS_W);
      head_end_first = 16'(hdr_at) + total;
    end

    assign shape = first ? shape_first : shape_r;
    assign head_end = first ? head_end_first : head_end_r;
    assign beats = first ? BEATS_W'(1) : beats_r + BEATS_W'(beats_r != '1);
    assign frame_bytes = 16'(BEAT_BYTES) * 16'(beats - 1'b1) + 16'($countones(i_rx_keep[l]));
    assign frame_end[l] = i_rx_valid[l] && sync_r && i_rx_last[l];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sync_r <= 1'b0;
        mid_r  <= 1'b0;
      end else if (i_rx_valid[l]) begin
        if (!sync_r) begin
          sync_r <= i_rx_last[l];
        end else begin
          mid_r <= !i_rx_last[l];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rx_valid[l]) begin
        beats_r <= beats;
        if (first) begin
          shape_r <= shape_first;
          head_end_r <= head_end_first;
        end
      end
    end

    // outcomes follow frame ends in order, a few cycles later
    assign outcome[l] = i_rx_cnt_ev[l][CNT_FRAMES];
    assign admitted[l] = outcome[l] && ((i_rx_cnt_ev[l] & ~((LINE_CNT'(1) << CNT_FRAMES) |
                                                           (LINE_CNT'(1) << CNT_RESYNC) |
                                                           (LINE_CNT'(1) << CNT_RETX))) == '0);
    assign shape_out[l] = queue[rd_r];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_r   <= '0;
        rd_r   <= '0;
        used_r <= '0;
      end else begin
        if (frame_end[l]) begin
          wr_r <= wr_r + 1'b1;
        end
        if (outcome[l]) begin
          rd_r <= rd_r + 1'b1;
        end
        used_r <= used_r + (SHAPE_PTR_W + 1)'(frame_end[l]) - (SHAPE_PTR_W + 1)'(outcome[l]);
      end
    end

    always_comb begin
      shape_end = shape;
      shape_end.beats = (beats == BEATS_W'(1)) ? BEATS_ONE :
          ((beats == BEATS_W'(2)) ? BEATS_TWO : BEATS_MORE);
      shape_end.padded = frame_bytes > head_end;
    end

    always_ff @(posedge i_clk) begin
      if (frame_end[l]) begin
        queue[wr_r] <= shape_end;
      end
    end

    // the queue pairs every frame end with one outcome
    a_shape_pop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) outcome[l] |-> used_r != '0);
    a_shape_push :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_end[l] |-> used_r < (SHAPE_PTR_W + 1)'(SHAPE_DEPTH));
  end

  // header shapes of the frames that were admitted
  covergroup cg_header with function sample (
      logic vlan, ihl_class_e ihl, beats_e beats, logic padded
  );
    option.per_instance = 0;
    cp_shape: coverpoint {
      vlan, ihl
    } {
      bins plain_ihl5 = {{1'b0, IHL_PLAIN}};
      bins plain_options = {{1'b0, IHL_OPTIONS}};
      bins plain_ihl15 = {{1'b0, IHL_LARGEST}};
      bins tagged_ihl5 = {{1'b1, IHL_PLAIN}};
      bins tagged_options = {{1'b1, IHL_OPTIONS}};
      bins tagged_ihl15 = {{1'b1, IHL_LARGEST}};
    }
    cp_beats: coverpoint beats {
      bins one_beat = {BEATS_ONE}; bins two_beats = {BEATS_TWO}; bins more_beats = {BEATS_MORE};
    }
    cp_padded: coverpoint padded {bins padding = {1};}
  endgroup

  // payload start within the frame, and the last cell within one beat or across two
  covergroup cg_align with function sample (logic [BEAT_OFFS_W+1:0] offset, logic one_beat);
    option.per_instance = 0;
    cp_start: coverpoint offset {
      bins byte_62 = {62};
      bins byte_66 = {66};
      bins byte_70 = {70};
      bins byte_74 = {74};
      bins byte_78 = {78};
      bins byte_82 = {82};
      bins byte_86 = {86};
      bins byte_90 = {90};
      bins byte_94 = {94};
      bins byte_98 = {98};
      bins byte_102 = {102};
      bins byte_106 = {106};
    }
    cp_last_cell: coverpoint one_beat {bins within_beat = {1}; bins across_beats = {0};}
    x_start_last: cross cp_start, cp_last_cell;
  endgroup

  cg_header header_cg = new();
  cg_align  align_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && run_r) begin
      for (int l = 0; l < NUM_LINE; l++) begin
        if (admitted[l]) begin
          header_cg.sample(shape_out[l].vlan, shape_out[l].ihl, shape_out[l].beats,
                           shape_out[l].padded);
          if (shape_out[l].payload) begin
            align_cg.sample(shape_out[l].start, shape_out[l].last_within);
          end
        end
      end
    end
  end

  // outcome classes of each line, from the receive pipeline and from the sequencer
  covergroup cg_outcome with function sample (
      line_e line, logic [LINE_CNT-1:0] rx, logic [LINE_CNT-1:0] seq
  );
    option.per_instance = 0;
    cp_err_tuser: coverpoint line iff (rx[CNT_ERR_TUSER]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_err_length: coverpoint line iff (rx[CNT_ERR_LENGTH]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_err_ipv4: coverpoint line iff (rx[CNT_ERR_IPV4]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_err_proto: coverpoint line iff (rx[CNT_ERR_PROTO]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_err_frag: coverpoint line iff (rx[CNT_ERR_FRAG]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_err_channel: coverpoint line iff (rx[CNT_ERR_CHANNEL]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_err_session_header: coverpoint line iff (rx[CNT_ERR_SESSION]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_err_session_seq: coverpoint line iff (seq[CNT_ERR_SESSION]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_duplicate_header: coverpoint line iff (rx[CNT_DUPLICATE]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_duplicate_seq: coverpoint line iff (seq[CNT_DUPLICATE]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_ovf_cells: coverpoint line iff (rx[CNT_OVF_CELLS]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_ovf_hold: coverpoint line iff (seq[CNT_OVF_HOLD]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_drain: coverpoint line iff (seq[CNT_DRAIN]) {bins line_a = {LINE_A}; bins line_b = {LINE_B};}
    cp_record: coverpoint line iff (seq[CNT_RECORD]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_control: coverpoint line iff (seq[CNT_CONTROL]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_resync: coverpoint line iff (rx[CNT_RESYNC]) {
      bins line_a = {LINE_A}; bins line_b = {LINE_B};
    }
    cp_retx: coverpoint line iff (rx[CNT_RETX]) {bins line_a = {LINE_A}; bins line_b = {LINE_B};}
  endgroup

  cg_outcome outcome_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && run_r) begin
      for (int l = 0; l < NUM_LINE; l++) begin
        outcome_cg.sample(line_e'(l), i_rx_cnt_ev[l], i_seq_cnt_ev[l]);
      end
    end
  end

  // decisions of the sequencer against the channel's mode
  logic arr_event;
  logic svc_event;
  logic tmr_event;
  logic running;
  logic forward;
  logic report;

  assign arr_event = i_dec_valid && ((i_dec_src == EV_ARR_A) || (i_dec_src == EV_ARR_B));
  assign svc_event = i_dec_valid && (i_dec_src == EV_SERVICE);
  assign tmr_event = i_dec_valid && (i_dec_src == EV_TIMER);
  assign running = (i_dec_mode == MODE_RUN) || (i_dec_mode == MODE_WAIT) ||
      (i_dec_mode == MODE_RECOVER);
  assign forward = i_dec_rec_valid && (i_dec_rec_type == REC_DATA);
  assign report = i_dec_rec_valid && (i_dec_rec_type == REC_GAP);

  covergroup cg_decision with function sample (
      mode_e mode,
      mode_e next_mode,
      logic arrival,
      logic service,
      logic timer,
      logic drop,
      logic retx,
      logic forward,
      logic report,
      logic end_record,
      logic push,
      logic pop,
      logic request,
      logic counted,
      line_cnt_e cnt,
      logic pending,
      logic run_mode
  );
    option.per_instance = 0;

    // arrivals
    cp_forward: coverpoint mode iff (arrival && !drop && forward && !retx) {
      bins armed = {MODE_ARMED};
      bins run = {MODE_RUN};
      bins waiting = {MODE_WAIT};
      bins recover = {MODE_RECOVER};
    }
    cp_forward_retx: coverpoint mode iff (arrival && !drop && forward && retx) {
      bins recover = {MODE_RECOVER};
    }
    cp_duplicate: coverpoint mode iff (arrival && !drop && counted && cnt == CNT_DUPLICATE) {
      bins armed = {MODE_ARMED};
      bins run = {MODE_RUN};
      bins waiting = {MODE_WAIT};
      bins recover = {MODE_RECOVER};
      bins ended = {MODE_ENDED};
    }
    cp_hold: coverpoint mode iff (arrival && push) {
      bins run = {MODE_RUN}; bins waiting = {MODE_WAIT}; bins recover = {MODE_RECOVER};
    }
    cp_ovf_hold: coverpoint mode iff (arrival && counted && cnt == CNT_OVF_HOLD) {
      bins run = {MODE_RUN}; bins waiting = {MODE_WAIT}; bins recover = {MODE_RECOVER};
    }
    cp_control: coverpoint mode iff (arrival && counted && cnt == CNT_CONTROL) {
      bins armed = {MODE_ARMED};
      bins run = {MODE_RUN};
      bins waiting = {MODE_WAIT};
      bins recover = {MODE_RECOVER};
      bins ended = {MODE_ENDED};
    }
    cp_end_at_arrival: coverpoint mode iff (arrival && end_record) {
      bins armed = {MODE_ARMED}; bins run = {MODE_RUN};
    }
    cp_err_session: coverpoint mode iff (arrival && counted && cnt == CNT_ERR_SESSION) {
      bins run = {MODE_RUN}; bins waiting = {MODE_WAIT}; bins recover = {MODE_RECOVER};
    }
    cp_drain: coverpoint mode iff (arrival && counted && cnt == CNT_DRAIN) {
      bins off = {MODE_OFF}; bins run = {MODE_RUN};
    }
    cp_bad_frame: coverpoint mode iff (arrival && drop) {bins run = {MODE_RUN};}

    // re-examinations and the other service events
    cp_turn_off: coverpoint mode iff (service && next_mode == MODE_OFF && mode != MODE_OFF) {
      bins armed = {MODE_ARMED};
      bins run = {MODE_RUN};
      bins waiting = {MODE_WAIT};
      bins recover = {MODE_RECOVER};
      bins ended = {MODE_ENDED};
    }
    cp_drain_held: coverpoint mode iff (service && pop && cnt == CNT_DRAIN) {bins off = {MODE_OFF};}
    cp_free_after_end: coverpoint mode iff (service && pop && !run_mode && cnt == CNT_DUPLICATE) {
      bins ended = {MODE_ENDED};
    }
    cp_arm: coverpoint next_mode iff (service && mode == MODE_OFF && next_mode != MODE_OFF) {
      bins to_armed = {MODE_ARMED}; bins to_run = {MODE_RUN};
    }
    cp_end_at_reexam: coverpoint mode iff (service && end_record) {
      bins waiting = {MODE_WAIT}; bins recover = {MODE_RECOVER};
    }
    cp_forward_held: coverpoint mode iff (service && forward) {
      bins waiting = {MODE_WAIT}; bins recover = {MODE_RECOVER};
    }
    cp_free_held: coverpoint mode iff (service && pop && run_mode && cnt == CNT_DUPLICATE) {
      bins waiting = {MODE_WAIT}; bins recover = {MODE_RECOVER};
    }
    cp_reexam_end: coverpoint mode iff (service && pending && run_mode && !pop && !end_record &&
                                        next_mode != MODE_OFF) {
      bins run = {MODE_RUN}; bins waiting = {MODE_WAIT}; bins recover = {MODE_RECOVER};
    }

    // timer expiries
    cp_request_at_expiry: coverpoint mode iff (timer && request) {
      bins first_wait = {MODE_WAIT}; bins repeat_recover = {MODE_RECOVER};
    }
    cp_report_at_expiry: coverpoint mode iff (timer && report) {
      bins window_wait = {MODE_WAIT}; bins retries_recover = {MODE_RECOVER};
    }

    // gap rules after an arrival that leaves E, and what asks for a gap
    cp_gap_rules: coverpoint next_mode iff (arrival && !end_record && !report && !request &&
                                            (push || (counted && cnt inside {CNT_OVF_HOLD, CNT_CONTROL}))) {
      bins to_run = {MODE_RUN}; bins to_wait = {MODE_WAIT}; bins stay_recover = {MODE_RECOVER};
    }
    cp_request: coverpoint {
      arrival, service, timer
    } iff (request) {
      bins at_arrival = {3'b100}; bins at_reexam = {3'b010}; bins at_expiry = {3'b001};
    }
  endgroup

  cg_decision decision_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && run_r && i_dec_valid) begin
      decision_cg.sample(i_dec_mode, i_dec_next_mode, arr_event, svc_event, tmr_event,
                         i_dec_kind == ARR_DROP, i_dec_retx, forward, report,
                         i_dec_rec_valid && (i_dec_rec_type == REC_END), i_dec_push, i_dec_pop,
                         i_dec_req_valid, i_dec_cnt_valid, i_dec_cnt, i_dec_pending, running);
    end
  end

  // how a gap at E ends
  typedef enum logic [3:0] {
    GAP_NONE            = 4'd0,
    GAP_FILLED_WAIT     = 4'd1,
    GAP_FILLED_RECOVER  = 4'd2,
    GAP_RECOVERED       = 4'd3,
    GAP_REPORT_WINDOW   = 4'd4,
    GAP_REPORT_DEFINITE = 4'd5,
    GAP_REPORT_RETRIES  = 4'd6,
    GAP_REPORT_REPEATED = 4'd7,
    GAP_REPORT_LIMIT    = 4'd8,
    GAP_DRAINED         = 4'd9
  } gap_end_e;

  gap_end_e gap_end;

  always_comb begin
    gap_end = GAP_NONE;
    if (arr_event && forward && !i_dec_retx && (i_dec_mode == MODE_WAIT)) begin
      gap_end = GAP_FILLED_WAIT;
    end else if (arr_event && forward && !i_dec_retx && (i_dec_mode == MODE_RECOVER)) begin
      gap_end = GAP_FILLED_RECOVER;
    end else if (arr_event && forward && i_dec_retx && (i_dec_mode == MODE_RECOVER)) begin
      gap_end = GAP_RECOVERED;
    end else if (tmr_event && report && (i_dec_mode == MODE_WAIT)) begin
      gap_end = GAP_REPORT_WINDOW;
    end else if (tmr_event && report && (i_dec_retry == '0)) begin
      gap_end = GAP_REPORT_RETRIES;
    end else if (tmr_event && report) begin
      gap_end = GAP_REPORT_REPEATED;
    end else if (report && (i_dec_next_held > i_dec_hold_limit)) begin
      gap_end = GAP_REPORT_LIMIT;
    end else if (report) begin
      gap_end = GAP_REPORT_DEFINITE;
    end else if (svc_event && (i_dec_next_mode == MODE_OFF) &&
                 ((i_dec_mode == MODE_WAIT) || (i_dec_mode == MODE_RECOVER))) begin
      gap_end = GAP_DRAINED;
    end
  end

  covergroup cg_gap with function sample (gap_end_e how);
    option.per_instance = 0;
    cp_end: coverpoint how {
      bins filled_by_other_line = {GAP_FILLED_WAIT};
      bins filled_while_requested = {GAP_FILLED_RECOVER};
      bins recovered = {GAP_RECOVERED};
      bins reported_at_window_end = {GAP_REPORT_WINDOW};
      bins reported_definite = {GAP_REPORT_DEFINITE};
      bins reported_after_first_request = {GAP_REPORT_RETRIES};
      bins reported_after_retries = {GAP_REPORT_REPEATED};
      bins reported_by_hold_limit = {GAP_REPORT_LIMIT};
      bins drained = {GAP_DRAINED};
    }
  endgroup

  cg_gap gap_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && run_r && (gap_end != GAP_NONE)) begin
      gap_cg.sample(gap_end);
    end
  end

  // room: sub-banks, hold stores, the record stream and the request port
  logic rec_hdr_r;
  logic rec_fire;
  logic rec_held;

  // records waiting for bnt_feed_out while an arrival that pushes no record is decided
  assign rec_held = i_seq_rec_valid && !i_seq_rec_ready;

  assign rec_fire = i_rec_tvalid && i_rec_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_hdr_r <= 1'b1;
    end else if (rec_fire) begin
      rec_hdr_r <= i_rec_tlast;
    end
  end

  covergroup cg_room with function sample (
      logic [2*NUM_SUB-1:0] sub_full,
      logic [NUM_LINE-1:0] hold_full,
      logic rec_stall,
      logic header,
      logic seq_stall,
      logic tx_stall,
      logic dup_held,
      logic hold_held
  );
    option.per_instance = 0;
    cp_sub_a0_full: coverpoint sub_full[0] {bins no_cell = {1};}
    cp_sub_a1_full: coverpoint sub_full[1] {bins no_cell = {1};}
    cp_sub_b0_full: coverpoint sub_full[2] {bins no_cell = {1};}
    cp_sub_b1_full: coverpoint sub_full[3] {bins no_cell = {1};}
    cp_hold_a_full: coverpoint hold_full[LINE_A] {bins no_descriptor = {1};}
    cp_hold_b_full: coverpoint hold_full[LINE_B] {bins no_descriptor = {1};}
    cp_rec_stall: coverpoint header iff (rec_stall) {
      bins header_beat = {1}; bins payload_beat = {0};
    }
    cp_seq_stall: coverpoint seq_stall {bins held = {1};}
    cp_tx_stall: coverpoint tx_stall {bins held = {1};}
    cp_duplicate_records_held: coverpoint dup_held {bins decided = {1};}
    cp_hold_records_held: coverpoint hold_held {bins decided = {1};}
  endgroup

  cg_room room_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && run_r) begin
      room_cg.sample({
                     i_avail[LINE_B][1] == '0,
                     i_avail[LINE_B][0] == '0,
                     i_avail[LINE_A][1] == '0,
                     i_avail[LINE_A][0] == '0
                     }, {i_hold_free[LINE_B] == '0, i_hold_free[LINE_A] == '0},
                     i_rec_tvalid && !i_rec_tready, rec_hdr_r, i_gcnt_ev[CNT_SEQ_STALL],
                     i_tx_tvalid && !i_tx_tready,
                     rec_held && arr_event && i_dec_cnt_valid && (i_dec_cnt == CNT_DUPLICATE),
                     rec_held && arr_event && i_dec_push);
    end
  end

  // records at the port, by type and source
  logic [BYTE_W-1:0] rec_type;
  logic [BYTE_W-1:0] rec_src;
  logic              rec_full_tail;

  assign rec_type = i_rec_tdata[BYTE_W*RH_TYPE+:BYTE_W];
  assign rec_src = i_rec_tdata[BYTE_W*RH_SOURCE+:BYTE_W];
  assign rec_full_tail = &i_rec_tkeep;

  covergroup cg_record with function sample (
      logic header, logic [BYTE_W-1:0] rtype, logic [BYTE_W-1:0] src, logic last, logic full
  );
    option.per_instance = 0;
    cp_type: coverpoint rtype iff (header) {
      bins data = {REC_DATA}; bins gap = {REC_GAP}; bins end_of_session = {REC_END};
    }
    cp_source: coverpoint src iff (header && rtype == BYTE_W'(REC_DATA)) {
      bins line_a = {SRC_LINE_A};
      bins line_b = {SRC_LINE_B};
      bins retx_a = {SRC_RETX_A};
      bins retx_b = {SRC_RETX_B};
    }
    cp_last_beat: coverpoint full iff (!header && last) {bins whole = {1}; bins partial = {0};}
  endgroup

  cg_record record_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && run_r && rec_fire) begin
      record_cg.sample(rec_hdr_r, rec_type, rec_src, i_rec_tlast, rec_full_tail);
    end
  end

endmodule
