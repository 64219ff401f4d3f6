module tb_feed_small;
  import bnt_feed_pkg::*;

  localparam int REQ_RANDOM_CYCLES = 6000;
  localparam int REQ_IDLE_LATENCY = 6;
  localparam int REQ_WAIT_LIMIT = NUM_CH + 8;
  localparam int REQ_FILLERS = 6;
  localparam int REQ_SET = 10;
  localparam int REQ_FEW_CH = 5;
  localparam int OUT_RANDOM_RECORDS = 700;
  localparam int OUT_BURST_RECORDS = 30;
  localparam int OUT_HDR_LATENCY = 1;
  localparam int OUT_READ_AHEAD = 2;
  localparam int CELL_IDS = 512;
  localparam int CNT_RANDOM_READS = 400;
  localparam int IRQ_SETTLE = 4;
  localparam int RESET_QUIET = 40;
  localparam int DRAIN_LIMIT = 4000;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam int FRAME_BYTES = 62;
  localparam int NUM_ERR = 7;

  // register map as the specification's tables give it
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_PARAM = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_IRQ_STATUS = 12'h00c;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] A_OWN_MAC_LO = 12'h014;
  localparam logic [11:0] A_OWN_MAC_HI = 12'h018;
  localparam logic [11:0] A_OWN_IP = 12'h01c;
  localparam logic [11:0] A_OWN_PORT = 12'h020;
  localparam logic [11:0] A_GW_MAC_LO = 12'h024;
  localparam logic [11:0] A_GW_MAC_HI = 12'h028;
  localparam logic [11:0] A_SKEW = 12'h02c;
  localparam logic [11:0] A_TIMEOUT = 12'h030;
  localparam logic [11:0] A_LIMITS = 12'h034;
  localparam logic [11:0] A_FREE_CELLS = 12'h038;
  localparam logic [11:0] A_HOLD_FREE = 12'h03c;
  localparam logic [11:0] A_CNT = 12'h100;
  localparam logic [11:0] A_CH = 12'h800;
  localparam int NUM_GLOBAL_REGS = 16;
  localparam int NUM_CH_REGS = 16;

  localparam int KIND_NONE = 0;
  localparam int KIND_RO = 1;
  localparam int KIND_RW = 2;
  localparam int KIND_W1C = 3;

  `define TB_ERR(msg) begin errors++; $error("cycle %0d: %s", mcycle, msg); end

  // clock and reset
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // request unit
  global_cfg_t                  req_global;
  ch_cfg_t                      req_ch_cfg     [  NUM_CH];
  logic                         req_valid;
  logic                         req_ready;
  retx_req_t                    req;
  logic                         tx_tvalid;
  logic                         tx_tready;
  logic        [    DATA_W-1:0] tx_tdata;
  logic        [    KEEP_W-1:0] tx_tkeep;
  logic                         tx_tlast;
  logic                         sent;

  // record unit
  logic                         rec_valid;
  logic                         rec_ready;
  record_t                      rec;
  logic                         pkt_valid;
  logic                         pkt_ready;
  line_e                        pkt_line;
  free_t                        pkt;
  logic                         cell_valid;
  logic                         cell_ready;
  logic        [    DATA_W-1:0] cell_data;
  logic                         cell_last;
  logic                         rec_tvalid;
  logic                         rec_tready;
  logic        [    DATA_W-1:0] rec_tdata;
  logic        [    KEEP_W-1:0] rec_tkeep;
  logic                         rec_tlast;
  logic        [GLOBAL_CNT-1:0] out_gcnt_ev;
  logic        [     SEQ_W-1:0] out_lost_count;

  // registers
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic        [          11:0] paddr;
  logic        [          31:0] pwdata;
  logic                         pready;
  logic        [          31:0] prdata;
  logic                         pslverr;
  global_cfg_t                  csr_global;
  ch_cfg_t                      csr_ch_cfg     [  NUM_CH];
  ch_status_t                   ch_status      [  NUM_CH];
  logic        [      CELL_W:0] free_cells     [NUM_LINE];
  logic        [HOLD_CNT_W-1:0] hold_free      [NUM_LINE];
  logic        [  LINE_CNT-1:0] rx_cnt_ev      [NUM_LINE];
  logic        [  LINE_CNT-1:0] seq_cnt_ev     [NUM_LINE];
  logic        [GLOBAL_CNT-1:0] gcnt_ev;
  logic        [     SEQ_W-1:0] lost_count;
  logic                         drained;
  logic                         irq;

  bnt_feed_req u_req (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_global   (req_global),
      .i_ch_cfg   (req_ch_cfg),
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req      (req),
      .o_tx_tvalid(tx_tvalid),
      .i_tx_tready(tx_tready),
      .o_tx_tdata (tx_tdata),
      .o_tx_tkeep (tx_tkeep),
      .o_tx_tlast (tx_tlast),
      .o_sent     (sent)
  );

  bnt_feed_out u_out (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rec_valid (rec_valid),
      .o_rec_ready (rec_ready),
      .i_rec       (rec),
      .o_pkt_valid (pkt_valid),
      .i_pkt_ready (pkt_ready),
      .o_pkt_line  (pkt_line),
      .o_pkt       (pkt),
      .i_cell_valid(cell_valid),
      .o_cell_ready(cell_ready),
      .i_cell_data (cell_data),
      .i_cell_last (cell_last),
      .o_rec_tvalid(rec_tvalid),
      .i_rec_tready(rec_tready),
      .o_rec_tdata (rec_tdata),
      .o_rec_tkeep (rec_tkeep),
      .o_rec_tlast (rec_tlast),
      .o_gcnt_ev   (out_gcnt_ev),
      .o_lost_count(out_lost_count)
  );

  bnt_feed_csr u_csr (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_global    (csr_global),
      .o_ch_cfg    (csr_ch_cfg),
      .i_ch_status (ch_status),
      .i_free_cells(free_cells),
      .i_hold_free (hold_free),
      .i_rx_cnt_ev (rx_cnt_ev),
      .i_seq_cnt_ev(seq_cnt_ev),
      .i_gcnt_ev   (gcnt_ev),
      .i_lost_count(lost_count),
      .i_drained   (drained),
      .o_irq       (irq)
  );

  // random numbers, one stream per process
  int seed;
  int errors;
  int unsigned rng_req;
  int unsigned rng_out;
  int unsigned rng_rd;
  int unsigned rng_csr;
  int unsigned rng_ev;

  function automatic int unsigned xs(inout int unsigned s);
    s = s ^ (s << 13);
    s = s ^ (s >> 17);
    s = s ^ (s << 5);
    return s;
  endfunction

  function automatic bit pct(inout int unsigned s, input int p);
    return (xs(s) % 100) < p;
  endfunction

  function automatic logic [63:0] r64(inout int unsigned s);
    logic [31:0] hi;
    hi = xs(s);
    return {hi, xs(s)};
  endfunction

  function automatic logic [79:0] r80(inout int unsigned s);
    logic [15:0] hi;
    hi = 16'(xs(s));
    return {hi, r64(s)};
  endfunction

  function automatic logic [47:0] r48(inout int unsigned s);
    logic [15:0] hi;
    hi = 16'(xs(s));
    return {hi, xs(s)};
  endfunction

  // each bit set with a chance of one in two to the power n
  function automatic logic [31:0] sparse(inout int unsigned s, input int n);
    logic [31:0] v;
    v = xs(s);
    for (int i = 1; i < n; i++) v = v & xs(s);
    return v;
  endfunction

  function automatic int unsigned seed_of(input int salt);
    int unsigned s;
    s = 32'h9e37_79b9 ^ (unsigned'(seed) * 32'h85eb_ca6b) ^ (unsigned'(salt) * 32'hc2b2_ae35);
    if (s == 0) s = 1;
    return s;
  endfunction

  // cycle counts, mcycle is the number of the last clock edge
  int cycle;
  int mcycle;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------------------------
  // request frames

  retx_req_t              req_pend        [NUM_CH] [$];
  int                     req_wait        [NUM_CH];
  int                     req_log         [     $];
  logic      [      63:0] req_log_seq     [     $];
  bit                     req_taken;
  bit                     req_in_reset;
  bit                     tx_hold;
  logic      [DATA_W-1:0] tx_prev;
  int                     req_push_cycle;
  int                     req_frame_cycle;
  int                     req_frames;
  int                     req_replaced;
  int                     req_stalls;

  // the frame that the specification's table gives for a request
  function automatic logic [DATA_W-1:0] req_frame(input retx_req_t r);
    logic [       7:0] b    [64];
    logic [      31:0] sum;
    logic [      15:0] csum;
    logic [DATA_W-1:0] f;
    for (int i = 0; i < 64; i++) b[i] = 8'h00;
    for (int i = 0; i < 6; i++) begin
      b[i]   = req_global.gw_mac[47-8*i-:8];
      b[6+i] = req_global.own_mac[47-8*i-:8];
    end
    b[12] = 8'h08;
    b[13] = 8'h00;
    b[14] = 8'h45;
    b[15] = 8'h00;
    b[16] = 8'h00;
    b[17] = 8'd48;
    b[20] = 8'h40;
    b[22] = 8'd64;
    b[23] = 8'd17;
    for (int i = 0; i < 4; i++) begin
      b[26+i] = req_global.own_ip[31-8*i-:8];
      b[30+i] = req_ch_cfg[r.ch].server_ip[31-8*i-:8];
    end
    b[34] = req_global.own_port[15:8];
    b[35] = req_global.own_port[7:0];
    b[36] = req_ch_cfg[r.ch].server_port[15:8];
    b[37] = req_ch_cfg[r.ch].server_port[7:0];
    b[38] = 8'h00;
    b[39] = 8'd28;
    for (int i = 0; i < 10; i++) b[42+i] = r.session[79-8*i-:8];
    for (int i = 0; i < 8; i++) b[52+i] = r.seq[63-8*i-:8];
    b[60] = r.count[15:8];
    b[61] = r.count[7:0];
    sum   = 0;
    for (int i = 14; i < 34; i += 2) sum += {16'h0, b[i], b[i+1]};
    while (sum > 32'h0000_ffff) sum = (sum & 32'h0000_ffff) + (sum >> 16);
    csum = ~sum[15:0];
    b[24] = csum[15:8];
    b[25] = csum[7:0];
    f = '0;
    for (int i = 0; i < 64; i++) f[8*i+:8] = b[i];
    return f;
  endfunction

  function automatic int req_channel_of(input logic [DATA_W-1:0] f);
    logic [31:0] ip;
    logic [15:0] port;
    ip   = {f[8*30+:8], f[8*31+:8], f[8*32+:8], f[8*33+:8]};
    port = {f[8*36+:8], f[8*37+:8]};
    for (int c = 0; c < NUM_CH; c++) begin
      if (req_ch_cfg[c].server_ip == ip && req_ch_cfg[c].server_port == port) return c;
    end
    return -1;
  endfunction

  task automatic req_check_frame();
    int ch;
    int hit;
    ch  = req_channel_of(tx_tdata);
    hit = -1;
    if (tx_tkeep !== KEEP_W'((65'd1 << FRAME_BYTES) - 65'd1)) `TB_ERR("request tkeep")
    if (tx_tlast !== 1'b1) `TB_ERR("request tlast low")
    if (ch < 0) begin
      `TB_ERR("request frame of no channel")
      return;
    end
    for (int i = 0; i < req_pend[ch].size(); i++) begin
      if (req_frame(req_pend[ch][i]) === tx_tdata) begin
        hit = i;
        break;
      end
    end
    if (hit < 0) begin
      `TB_ERR($sformatf("request frame of channel %0d matches no pending request", ch))
      if (req_pend[ch].size() > 0) begin
        $display("  expected %h", req_frame(req_pend[ch][req_pend[ch].size()-1]));
        $display("  got      %h", tx_tdata);
      end
      return;
    end
    req_log.push_back(ch);
    req_log_seq.push_back(req_pend[ch][hit].seq);
    req_replaced += hit;
    for (int i = 0; i <= hit; i++) void'(req_pend[ch].pop_front());
    for (int c = 0; c < NUM_CH; c++) begin
      if (c != ch && req_pend[c].size() > 0) begin
        req_wait[c]++;
        if (req_wait[c] == REQ_WAIT_LIMIT) `TB_ERR($sformatf("channel %0d passed over", c))
      end
    end
    req_wait[ch] = 0;
    req_frames++;
    req_frame_cycle = cycle;
  endtask

  always @(posedge clk) begin
    req_taken = 1'b0;
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        req_pend[c].delete();
        req_wait[c] = 0;
      end
      tx_hold = 1'b0;
      if (tx_tvalid === 1'b1 && req_in_reset) `TB_ERR("o_tx_tvalid high in reset")
      req_in_reset = 1'b1;
    end else begin
      req_in_reset = 1'b0;
      if (sent !== (tx_tvalid && tx_tready)) `TB_ERR("o_sent differs from the frame handshake")
      if (tx_hold && (tx_tvalid !== 1'b1 || tx_tdata !== tx_prev))
        `TB_ERR("request beat not held while tready low")
      if (tx_tvalid && !tx_tready) req_stalls++;
      tx_hold = tx_tvalid && !tx_tready;
      tx_prev = tx_tdata;
      if (tx_tvalid && tx_tready) req_check_frame();
      if (req_valid && req_ready) begin
        if (req_pend[req.ch].size() == 0) req_wait[req.ch] = 0;
        req_pend[req.ch].push_back(req);
        req_taken = 1'b1;
        req_push_cycle = cycle;
      end
    end
  end

  function automatic retx_req_t req_make(input int ch);
    retx_req_t r;
    r.ch = CH_W'(ch);
    r.session = r80(rng_req);
    r.seq = r64(rng_req);
    r.count = MSG_CNT_W'(xs(rng_req));
    return r;
  endfunction

  task automatic req_push(input retx_req_t r);
    req = r;
    req_valid = 1'b1;
    do @(negedge clk); while (!req_taken);
    req_valid = 1'b0;
  endtask

  function automatic int req_pending();
    int n;
    n = 0;
    for (int c = 0; c < NUM_CH; c++) n += req_pend[c].size();
    return n;
  endfunction

  task automatic req_drain();
    int n;
    n = 0;
    tx_tready = 1'b1;
    while (req_pending() > 0 && n < DRAIN_LIMIT) begin
      @(negedge clk);
      n++;
    end
    if (req_pending() > 0) `TB_ERR("requests left unsent")
    repeat (8) @(negedge clk);
  endtask

  // cyclic order from the channel after last
  function automatic bit req_rr_order(input int first[$], input int rest[$], input int got[$]);
    int expect_order[$];
    int last;
    int c;
    if (got.size() != first.size() + rest.size()) return 0;
    for (int i = 0; i < first.size(); i++) if (got[i] != first[i]) return 0;
    last = first[first.size()-1];
    for (int k = 1; k <= NUM_CH; k++) begin
      c = (last + k) % NUM_CH;
      foreach (rest[i]) if (rest[i] == c) expect_order.push_back(c);
    end
    for (int i = 0; i < expect_order.size(); i++) begin
      if (got[first.size()+i] != expect_order[i]) return 0;
    end
    return 1;
  endfunction

  task automatic req_test();
    int order[NUM_CH];
    int fillers[$];
    int set[$];
    int got[$];
    int first[$];
    int rest[$];
    int swap;
    int j;
    int twice;
    int log_start;
    int stall_left;
    int few[REQ_FEW_CH];
    bit ok;
    retx_req_t older;
    retx_req_t newer;
    logic [31:0] sum;

    // distinct servers, so that a frame names its channel
    req_global.own_mac = r48(rng_req);
    req_global.gw_mac = r48(rng_req);
    req_global.own_ip = xs(rng_req);
    req_global.own_port = 16'(xs(rng_req));
    req_global.skew_window = '0;
    req_global.retx_timeout = '0;
    req_global.retx_retries = '0;
    req_global.retx_max_count = '0;
    req_global.own_ip[15:0] = 16'hffff;
    for (int c = 0; c < NUM_CH; c++) begin
      req_ch_cfg[c] = '0;
      req_ch_cfg[c].server_ip = {8'd10, 8'(c), 16'(xs(rng_req))};
      req_ch_cfg[c].server_port = 16'(xs(rng_req));
      if (c % 2 == 0) begin
        // the sum folds to above 0xffff, so the end-around carry is taken twice
        sum = 32'h4500 + 32'd48 + 32'h4000 + 32'h4011 + 32'(req_global.own_ip[31:16]) +
            32'(req_global.own_ip[15:0]) + 32'(req_ch_cfg[c].server_ip[31:16]);
        req_ch_cfg[c].server_ip[15:0] = 16'hffff - sum[15:0];
      end
    end

    // one request at a time, port ready
    tx_tready = 1'b1;
    repeat (6) begin
      repeat (10) @(negedge clk);
      req_push(req_make(int'(xs(rng_req) % NUM_CH)));
      repeat (12) @(negedge clk);
      if (req_pending() != 0) `TB_ERR("idle request not sent")
      else if (req_frame_cycle - req_push_cycle > REQ_IDLE_LATENCY)
        `TB_ERR($sformatf("idle request took %0d cycles", req_frame_cycle - req_push_cycle))
    end

    // round robin and replacement, with the port stalled while the set is pushed
    for (int c = 0; c < NUM_CH; c++) order[c] = c;
    for (int c = NUM_CH - 1; c > 0; c--) begin
      j = int'(xs(rng_req) % (c + 1));
      swap = order[c];
      order[c] = order[j];
      order[j] = swap;
    end
    for (int i = 0; i < REQ_FILLERS; i++) fillers.push_back(order[i]);
    for (int i = 0; i < REQ_SET; i++) set.push_back(order[REQ_FILLERS+i]);
    j = int'(xs(rng_req) % REQ_SET);
    twice = set[j];
    log_start = req_log.size();
    tx_tready = 1'b0;
    foreach (fillers[i]) begin
      req_push(req_make(fillers[i]));
      repeat (6) @(negedge clk);
    end
    foreach (set[i]) begin
      if (set[i] == twice) begin
        older = req_make(twice);
        req_push(older);
      end else begin
        req_push(req_make(set[i]));
      end
    end
    newer = req_make(twice);
    req_push(newer);
    repeat (6) @(negedge clk);
    req_drain();
    for (int i = log_start; i < req_log.size(); i++) got.push_back(req_log[i]);
    ok = 0;
    for (int p = 1; p <= REQ_FILLERS && !ok; p++) begin
      first.delete();
      rest.delete();
      for (int i = 0; i < p; i++) first.push_back(fillers[i]);
      for (int i = p; i < REQ_FILLERS; i++) rest.push_back(fillers[i]);
      foreach (set[i]) rest.push_back(set[i]);
      ok = req_rr_order(first, rest, got);
    end
    if (!ok) begin
      `TB_ERR("request frames not in round robin order")
      foreach (got[i]) $display("  frame %0d channel %0d", i, got[i]);
    end
    for (int i = log_start; i < req_log.size(); i++) begin
      if (req_log[i] == twice && req_log_seq[i] !== newer.seq) `TB_ERR("replaced request sent")
    end

    // pushes for a channel whose frame waits for the port leave one more frame, the newest
    tx_tready = 1'b0;
    j = int'(xs(rng_req) % NUM_CH);
    log_start = req_log.size();
    req_push(req_make(j));
    repeat (8) @(negedge clk);
    for (int i = 0; i < 6; i++) begin
      newer = req_make(j);
      req_push(newer);
      if (pct(rng_req, 50)) req_push(req_make((j + 1 + int'(xs(rng_req) % (NUM_CH - 1))) % NUM_CH));
      repeat (int'(xs(rng_req) % 4)) @(negedge clk);
    end
    repeat (6) @(negedge clk);
    req_drain();
    twice = 0;
    for (int i = log_start; i < req_log.size(); i++) begin
      if (req_log[i] == j) begin
        twice++;
        older.seq = req_log_seq[i];
      end
    end
    if (twice != 2) `TB_ERR($sformatf("%0d frames for one channel from a stalled port", twice))
    if (older.seq !== newer.seq) `TB_ERR("last frame of a stalled channel not its newest request")

    // random traffic, first on a few channels so that pushes replace each other
    for (int i = 0; i < REQ_FEW_CH; i++) few[i] = int'(xs(rng_req) % NUM_CH);
    stall_left = 0;
    for (int n = 0; n < REQ_RANDOM_CYCLES; n++) begin
      if (!(req_valid && !req_taken)) begin
        req_valid = pct(rng_req, 35);
        if (n < REQ_RANDOM_CYCLES / 2) begin
          j   = int'(xs(rng_req) % REQ_FEW_CH);
          req = req_make(few[j]);
        end else begin
          req = req_make(int'(xs(rng_req) % NUM_CH));
        end
      end
      if (stall_left > 0) begin
        tx_tready  = 1'b0;
        stall_left = stall_left - 1;
      end else begin
        tx_tready = pct(rng_req, 70);
        if (pct(rng_req, 1)) stall_left = 10 + int'(xs(rng_req) % 60);
      end
      @(negedge clk);
    end
    while (req_valid && !req_taken) @(negedge clk);
    req_valid = 1'b0;
    req_drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // records

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    bit                last;
    bit                hdr;
    rec_type_e         rtype;
    logic [63:0]       lost;
  } exp_beat_t;

  typedef struct {
    logic [CELL_W-1:0]  first_cell;
    logic [NCELL_W-1:0] cells;
    line_e              line;
  } exp_pkt_t;

  exp_beat_t              out_exp        [       $];
  exp_pkt_t               pkt_exp        [       $];
  logic      [DATA_W-1:0] cell_store     [CELL_IDS] [$];
  int                     rd_q           [       $];
  int                     rd_idx;
  int                     rd_valid_pct;
  int                     rd_ready_pct;
  int                     out_next_cell;
  bit                     rec_taken;
  bit                     out_in_reset;
  bit                     cell_taken;
  bit                     rec_hold;
  logic      [DATA_W-1:0] rec_prev_data;
  logic      [KEEP_W-1:0] rec_prev_keep;
  logic                   rec_prev_last;
  int                     out_push_cycle;
  int                     out_hdr_cycle;
  bit                     out_gapless;
  bit                     out_started;
  int                     out_bubbles;
  int                     out_records    [       4];
  int                     out_beats;
  int                     out_stalls;
  int                     pay_min;
  int                     pay_max;
  int                     pay_edge;

  // the header beat that the specification's table gives for a record
  function automatic logic [DATA_W-1:0] rec_header(input record_t r);
    logic [7:0] b[64];
    logic [DATA_W-1:0] f;
    for (int i = 0; i < 64; i++) b[i] = 8'h00;
    b[0] = 8'(r.rtype);
    b[1] = 8'(r.ch);
    for (int i = 0; i < 8; i++) b[8+i] = r.seq[8*i+:8];
    if (r.rtype == REC_DATA) begin
      b[2]  = 8'(r.src);
      b[4]  = r.count[7:0];
      b[5]  = r.count[15:8];
      b[6]  = r.skip[7:0];
      b[7]  = r.skip[15:8];
      b[16] = 8'(r.pay_bytes);
      b[17] = 8'(r.pay_bytes >> 8);
    end
    if (r.rtype == REC_GAP) begin
      for (int i = 0; i < 8; i++) begin
        b[24+i] = r.lost_seq[8*i+:8];
        b[32+i] = r.lost_count[8*i+:8];
      end
    end
    for (int i = 0; i < 10; i++) b[40+i] = r.session[79-8*i-:8];
    f = '0;
    for (int i = 0; i < 64; i++) f[8*i+:8] = b[i];
    return f;
  endfunction

  function automatic int pay_pick();
    int edge_sizes[12] = '{1, 2, 63, 64, 65, 127, 128, 129, 1388, 1389, 1451, 1452};
    int u;
    int e;
    u = int'(xs(rng_out) % 100);
    e = int'(xs(rng_out) % 12);
    if (u < 2) return 0;
    if (u < 30) return edge_sizes[e];
    if (u < 70) return 1 + int'(xs(rng_out) % 200);
    return 1 + int'(xs(rng_out) % MAX_PAYLOAD);
  endfunction

  // a record with random fields, including the ones that its type does not carry
  function automatic record_t out_make(input rec_type_e t);
    record_t r;
    int p;
    int k;
    r.rtype = t;
    r.ch = CH_W'(xs(rng_out));
    r.src = rec_src_e'(2'(xs(rng_out)));
    r.session = r80(rng_out);
    r.seq = r64(rng_out);
    r.count = MSG_CNT_W'(xs(rng_out));
    r.skip = MSG_CNT_W'(xs(rng_out));
    r.pay_bytes = PAY_W'(xs(rng_out));
    r.first_cell = CELL_W'(xs(rng_out));
    r.cells = NCELL_W'(xs(rng_out));
    r.lost_seq = r64(rng_out);
    r.lost_count = r64(rng_out);
    if (t == REC_DATA) begin
      p = pay_pick();
      k = (p + 63) / 64;
      r.pay_bytes = PAY_W'(p);
      r.cells = NCELL_W'(k);
      r.first_cell = CELL_W'(out_next_cell);
      out_next_cell = (out_next_cell + 1) % CELL_IDS;
      cell_store[r.first_cell].delete();
      for (int i = 0; i < k; i++) begin
        logic [DATA_W-1:0] d;
        for (int w = 0; w < DATA_W / 32; w++) d[32*w+:32] = xs(rng_out);
        cell_store[r.first_cell].push_back(d);
      end
      if (p < pay_min) pay_min = p;
      if (p > pay_max) pay_max = p;
      if (p == 1 || p == MAX_PAYLOAD || p == 64) pay_edge++;
    end
    return r;
  endfunction

  function automatic rec_type_e out_type_pick();
    int u;
    u = int'(xs(rng_out) % 10);
    if (u < 7) return REC_DATA;
    if (u < 9) return REC_GAP;
    return REC_END;
  endfunction

  // expected beats of a record taken into the queue
  task automatic out_expect(input record_t r);
    exp_beat_t e;
    exp_pkt_t  p;
    int        k;
    int        tail;
    e.data = rec_header(r);
    e.keep = '1;
    e.hdr = 1;
    e.rtype = r.rtype;
    e.lost = r.lost_count;
    k = (r.rtype == REC_DATA) ? int'(r.cells) : 0;
    e.last = (k == 0);
    out_exp.push_back(e);
    if (k > 0) begin
      p.first_cell = r.first_cell;
      p.cells = r.cells;
      p.line = (r.src == SRC_LINE_B || r.src == SRC_RETX_B) ? LINE_B : LINE_A;
      pkt_exp.push_back(p);
      tail = int'(r.pay_bytes) % 64;
      for (int i = 0; i < k; i++) begin
        e.data = cell_store[r.first_cell][i];
        e.hdr  = 0;
        e.last = (i == k - 1);
        e.keep = '1;
        if (e.last && tail != 0) e.keep = KEEP_W'((65'd1 << tail) - 65'd1);
        out_exp.push_back(e);
      end
    end
  endtask

  task automatic out_check_beat(output exp_beat_t e);
    if (out_exp.size() == 0) begin
      `TB_ERR("record beat with none expected")
      e.hdr = 0;
      return;
    end
    e = out_exp.pop_front();
    if (rec_tkeep !== e.keep) `TB_ERR($sformatf("record tkeep %h, expected %h", rec_tkeep, e.keep))
    if (rec_tlast !== e.last) `TB_ERR("record tlast")
    for (int i = 0; i < KEEP_W; i++) begin
      if (e.keep[i] && rec_tdata[8*i+:8] !== e.data[8*i+:8]) begin
        `TB_ERR($sformatf("record %s byte %0d is %h, expected %h", e.hdr ? "header" : "payload", i,
                          rec_tdata[8*i+:8], e.data[8*i+:8]))
        break;
      end
    end
    out_beats++;
  endtask

  always @(posedge clk) begin
    logic [GLOBAL_CNT-1:0] ev;
    exp_beat_t e;
    rec_taken  = 1'b0;
    cell_taken = 1'b0;
    if (!rst_n) begin
      out_exp.delete();
      pkt_exp.delete();
      rd_q.delete();
      rd_idx   = 0;
      rec_hold = 1'b0;
      if (rec_tvalid === 1'b1 && out_in_reset) `TB_ERR("o_rec_tvalid high in reset")
      out_in_reset = 1'b1;
    end else begin
      out_in_reset = 1'b0;

      // stream
      if (rec_hold && (rec_tvalid !== 1'b1 || rec_tdata !== rec_prev_data ||
                       rec_tkeep !== rec_prev_keep || rec_tlast !== rec_prev_last))
        `TB_ERR("record beat not held while tready low")
      rec_hold = rec_tvalid && !rec_tready;
      rec_prev_data = rec_tdata;
      rec_prev_keep = rec_tkeep;
      rec_prev_last = rec_tlast;
      ev = '0;
      e.hdr = 0;
      if (rec_tvalid && !rec_tready) begin
        ev[CNT_REC_STALL] = 1'b1;
        out_stalls++;
      end
      if (rec_tvalid && rec_tready) begin
        out_check_beat(e);
        if (e.hdr) begin
          out_hdr_cycle = cycle;
          out_records[e.rtype]++;
          if (e.rtype == REC_DATA) ev[CNT_REC_DATA] = 1'b1;
          if (e.rtype == REC_GAP) begin
            ev[CNT_REC_GAP]  = 1'b1;
            ev[CNT_MSG_LOST] = 1'b1;
          end
          if (e.rtype == REC_END) ev[CNT_REC_END] = 1'b1;
        end
      end
      if (out_gcnt_ev !== ev) `TB_ERR($sformatf("counter events %b, expected %b", out_gcnt_ev, ev))
      if (ev[CNT_MSG_LOST] && out_lost_count !== e.lost) `TB_ERR("lost count")
      if (out_gapless) begin
        if (rec_tvalid && rec_tready) out_started = 1'b1;
        else if (out_started && out_exp.size() > 0) out_bubbles++;
      end

      // records in, ahead of the packet reads since a record can be read in its push cycle
      if (rec_valid && rec_ready) begin
        rec_taken = 1'b1;
        out_push_cycle = cycle;
        out_expect(rec);
      end

      // packet reads
      if (pkt_valid && pkt_ready) begin
        if (pkt_exp.size() == 0) begin
          `TB_ERR("packet read with none expected")
        end else begin
          if (pkt.first_cell !== pkt_exp[0].first_cell || pkt.cells !== pkt_exp[0].cells ||
              pkt_line !== pkt_exp[0].line)
            `TB_ERR("packet read differs from the record")
          rd_q.push_back(int'(pkt_exp[0].first_cell));
          void'(pkt_exp.pop_front());
        end
      end
      if (cell_valid && cell_ready) begin
        cell_taken = 1'b1;
        if (cell_last) begin
          void'(rd_q.pop_front());
          rd_idx = 0;
        end else begin
          rd_idx++;
        end
      end
    end
  end

  // packet reader standing in for the buffer, a cell at the earliest in the cycle after its read
  always @(negedge clk) begin
    if (!rst_n) begin
      cell_valid = 1'b0;
      cell_last  = 1'b0;
      pkt_ready  = 1'b0;
    end else begin
      pkt_ready = (rd_q.size() < OUT_READ_AHEAD) && pct(rng_rd, rd_ready_pct);
      if (!(cell_valid && !cell_taken)) begin
        if (rd_q.size() > 0 && pct(rng_rd, rd_valid_pct)) begin
          cell_valid = 1'b1;
          cell_data  = cell_store[rd_q[0]][rd_idx];
          cell_last  = (rd_idx == cell_store[rd_q[0]].size() - 1);
        end else begin
          cell_valid = 1'b0;
          for (int w = 0; w < DATA_W / 32; w++) cell_data[32*w+:32] = xs(rng_rd);
          cell_last = xs(rng_rd) % 2 == 0;
        end
      end
    end
  end

  task automatic out_push(input record_t r);
    rec = r;
    rec_valid = 1'b1;
    do @(negedge clk); while (!rec_taken);
    rec_valid = 1'b0;
  endtask

  task automatic out_drain();
    int n;
    n = 0;
    rec_tready = 1'b1;
    rd_valid_pct = 100;
    rd_ready_pct = 100;
    while (out_exp.size() > 0 && n < DRAIN_LIMIT) begin
      @(negedge clk);
      n++;
    end
    if (out_exp.size() > 0) `TB_ERR("record beats left unsent")
    repeat (8) @(negedge clk);
  endtask

  task automatic out_test();
    record_t r;
    int stall_left;
    int mode;

    // one record at a time, everything ready: header in the cycle after the record push,
    // payload back to back
    rec_tready   = 1'b1;
    rd_valid_pct = 100;
    rd_ready_pct = 100;
    out_gapless  = 1'b1;
    for (int i = 0; i < 12; i++) begin
      repeat (6) @(negedge clk);
      out_started = 1'b0;
      r = out_make(i % 4 == 1 ? REC_GAP : (i % 4 == 3 ? REC_END : REC_DATA));
      out_push(r);
      repeat (40) @(negedge clk);
      if (out_exp.size() != 0) `TB_ERR("idle record not sent")
      else if (out_hdr_cycle - out_push_cycle > OUT_HDR_LATENCY)
        `TB_ERR($sformatf("idle record header took %0d cycles", out_hdr_cycle - out_push_cycle))
    end

    // a burst of records leaves without a bubble
    out_started = 1'b0;
    for (int i = 0; i < OUT_BURST_RECORDS; i++) out_push(out_make(out_type_pick()));
    out_drain();
    out_gapless = 1'b0;
    if (out_bubbles != 0) `TB_ERR($sformatf("%0d bubbles in the record stream", out_bubbles))

    // random traffic
    stall_left = 0;
    for (int i = 0; i < OUT_RANDOM_RECORDS; i++) begin
      if (i % 100 == 0) begin
        mode = int'(xs(rng_out) % 3);
        rd_valid_pct = (mode == 0) ? 100 : 50 + int'(xs(rng_out) % 50);
        rd_ready_pct = (mode == 0) ? 100 : 30 + int'(xs(rng_out) % 70);
      end
      r = out_make(out_type_pick());
      rec = r;
      rec_valid = 1'b1;
      do begin
        if (stall_left > 0) begin
          rec_tready = 1'b0;
          stall_left = stall_left - 1;
        end else begin
          rec_tready = pct(rng_out, 75);
          if (pct(rng_out, 1)) stall_left = 10 + int'(xs(rng_out) % 80);
        end
        @(negedge clk);
      end while (!rec_taken);
      rec_valid = 1'b0;
      while (pct(
          rng_out, 30
      )) begin
        rec_tready = pct(rng_out, 75);
        @(negedge clk);
      end
    end
    out_drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // registers

  logic [       31:0] reg_model      [   1024];
  logic [       63:0] cnt_val        [NUM_CNT];
  logic [       63:0] cnt_d1         [NUM_CNT];
  logic [       63:0] cnt_d2         [NUM_CNT];
  logic [       63:0] cnt_snap       [      4] [NUM_CNT];
  logic [       31:0] held_exp;
  logic [NUM_IRQ-1:0] irq_model;
  bit                 ev_random;
  int                 apb_accesses;
  int                 apb_errors;
  int                 cnt_two_source;
  int                 cnt_clears;

  function automatic int reg_kind(input logic [11:0] a);
    if (a[1:0] != 2'b00) return KIND_NONE;
    if (a < 12'h040) begin
      case (a)
        A_ID, A_PARAM, A_FREE_CELLS, A_HOLD_FREE: return KIND_RO;
        A_IRQ_STATUS: return KIND_W1C;
        default: return KIND_RW;
      endcase
    end
    if (a >= A_CNT && a < A_CNT + 12'(8 * NUM_CNT)) return KIND_RO;
    if (a >= A_CH) begin
      if (a[5:0] <= 6'h28) return KIND_RW;
      if (a[5:0] == 6'h30 || a[5:0] == 6'h34 || a[5:0] == 6'h38) return KIND_RO;
    end
    return KIND_NONE;
  endfunction

  function automatic logic [31:0] rw_mask(input logic [11:0] a);
    if (a >= A_CH) begin
      case (a[5:0])
        6'h00: return 32'h0000_0007;
        6'h08, 6'h10: return 32'h0000_ffff;
        6'h14: return 32'h0000_07ff;
        6'h20: return 32'hffff_0000;
        default: return 32'hffff_ffff;
      endcase
    end
    case (a)
      A_CTRL: return 32'h0;
      A_IRQ_ENABLE: return 32'h0000_001f;
      A_OWN_MAC_HI, A_OWN_PORT, A_GW_MAC_HI, A_SKEW: return 32'h0000_ffff;
      A_TIMEOUT: return 32'h000f_ffff;
      A_LIMITS: return 32'hffff_000f;
      default: return 32'hffff_ffff;
    endcase
  endfunction

  function automatic logic [31:0] exp_read(input logic [11:0] a);
    int c;
    c = int'(a[10:6]);
    case (reg_kind(
        a
    ))
      KIND_RW:  return reg_model[a[11:2]] & rw_mask(a);
      KIND_W1C: return 32'(irq_model);
      default: begin
      end
    endcase
    case (a)
      A_ID: return 32'h4644_0100;
      A_PARAM: return 32'(NUM_CH) | (32'd512 << 8);
      A_FREE_CELLS: return 32'(free_cells[0]) | (32'(free_cells[1]) << 16);
      A_HOLD_FREE: return 32'(hold_free[0]) | (32'(hold_free[1]) << 16);
      default: begin
      end
    endcase
    if (a >= A_CH) begin
      case (a[5:0])
        6'h30:
        return 32'(ch_status[c].mode) | (32'(ch_status[c].draining) << 4) |
            (32'(ch_status[c].learned) << 5) | (32'(ch_status[c].held) << 16);
        6'h34: return ch_status[c].expected[31:0];
        6'h38: return ch_status[c].expected[63:32];
        default: begin
        end
      endcase
    end
    return 32'h0;
  endfunction

  // counters and interrupt causes as the specification counts them
  always @(posedge clk) begin
    logic [63:0] inc[NUM_CNT];
    mcycle = mcycle + 1;
    for (int l = 0; l < NUM_LINE; l++) begin
      for (int i = 0; i < LINE_CNT; i++) begin
        inc[LINE_CNT*l+i] = 64'(rx_cnt_ev[l][i]) + 64'(seq_cnt_ev[l][i]);
        if (rx_cnt_ev[l][i] && seq_cnt_ev[l][i]) cnt_two_source++;
      end
    end
    for (int i = 0; i < GLOBAL_CNT; i++) inc[NUM_LINE*LINE_CNT+i] = 64'(gcnt_ev[i]);
    if (gcnt_ev[CNT_MSG_LOST]) inc[NUM_LINE*LINE_CNT+int'(CNT_MSG_LOST)] = lost_count;
    if (!rst_n) begin
      for (int k = 0; k < NUM_CNT; k++) begin
        cnt_val[k] = '0;
        cnt_d1[k]  = '0;
        cnt_d2[k]  = '0;
        for (int s = 0; s < 4; s++) cnt_snap[s][k] = '0;
      end
      held_exp  = '0;
      irq_model = '0;
    end else begin
      for (int k = 0; k < NUM_CNT; k++) begin
        cnt_val[k] = cnt_val[k] + cnt_d2[k];
        cnt_snap[mcycle%4][k] = cnt_val[k];
        cnt_d2[k] = cnt_d1[k];
        cnt_d1[k] = inc[k];
      end
      if (psel && penable && pwrite && paddr[11:2] == A_CTRL[11:2] && pwdata[1]) begin
        for (int k = 0; k < NUM_CNT; k++) begin
          cnt_val[k] = '0;
          cnt_d1[k]  = '0;
          cnt_d2[k]  = '0;
        end
        held_exp = '0;
        cnt_clears++;
      end
      if (gcnt_ev[CNT_REC_GAP]) irq_model[IRQ_GAP] = 1'b1;
      if (gcnt_ev[CNT_REC_END]) irq_model[IRQ_END] = 1'b1;
      for (int l = 0; l < NUM_LINE; l++) begin
        if (rx_cnt_ev[l][CNT_OVF_CELLS] || rx_cnt_ev[l][CNT_OVF_HOLD] ||
            seq_cnt_ev[l][CNT_OVF_CELLS] || seq_cnt_ev[l][CNT_OVF_HOLD])
          irq_model[IRQ_OVERFLOW] = 1'b1;
        for (int i = int'(CNT_ERR_TUSER); i <= int'(CNT_ERR_SESSION); i++) begin
          if (rx_cnt_ev[l][i] || seq_cnt_ev[l][i]) irq_model[IRQ_ERROR] = 1'b1;
        end
      end
      if (drained) irq_model[IRQ_DRAINED] = 1'b1;
    end
  end

  // The accesses and their checks run in one process, which the tasks below hand each access
  // to, so that the checks are compiled once.
  bit          apb_go;
  bit          apb_op_write;
  logic [11:0] apb_addr;
  logic [31:0] apb_wdata;
  logic [31:0] apb_rdata;

  always begin
    bit err;
    bit exp_err;
    int s;
    int kind;
    int k;
    logic [31:0] rd;
    logic [31:0] expect_rd;
    wait (apb_go);

    // one access from a falling edge to the falling edge after its access phase
    kind = reg_kind(apb_addr);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = apb_op_write;
    paddr = apb_addr;
    pwdata = apb_wdata;
    @(negedge clk);
    s = mcycle;
    penable = 1'b1;
    if (pready !== 1'b1) `TB_ERR("o_pready low in an access phase")
    rd  = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'(xs(rng_csr));
    pwdata = xs(rng_csr);
    apb_accesses++;
    if (err) apb_errors++;

    if (apb_op_write) begin
      exp_err = (kind == KIND_NONE || kind == KIND_RO);
      if (err !== exp_err)
        `TB_ERR($sformatf("write %h: pslverr %0d, expected %0d", apb_addr, err, exp_err))
      if (kind == KIND_RW) reg_model[apb_addr[11:2]] = apb_wdata;
      if (kind == KIND_W1C) irq_model = irq_model & ~apb_wdata[NUM_IRQ-1:0];
    end else begin
      exp_err = (kind == KIND_NONE);
      if (err !== exp_err)
        `TB_ERR($sformatf("read %h: pslverr %0d, expected %0d", apb_addr, err, exp_err))
      if (exp_err) begin
        expect_rd = 32'h0;
      end else if (apb_addr >= A_CNT && apb_addr < A_CNT + 12'(8 * NUM_CNT)) begin
        k = (int'(apb_addr) - int'(A_CNT)) / 8;
        if (apb_addr[2]) begin
          expect_rd = held_exp;
        end else begin
          expect_rd = cnt_snap[s%4][k][31:0];
          held_exp  = cnt_snap[s%4][k][63:32];
        end
      end else begin
        expect_rd = exp_read(apb_addr);
      end
      if (rd !== expect_rd) `TB_ERR($sformatf("read %h: %h, expected %h", apb_addr, rd, expect_rd))
    end
    apb_rdata = rd;
    apb_go = 1'b0;
  end

  task automatic apb_write(input logic [11:0] a, input logic [31:0] d);
    apb_addr = a;
    apb_wdata = d;
    apb_op_write = 1'b1;
    apb_go = 1'b1;
    wait (!apb_go);
  endtask

  task automatic apb_read(input logic [11:0] a, output logic [31:0] rd);
    apb_addr = a;
    apb_wdata = xs(rng_csr);
    apb_op_write = 1'b0;
    apb_go = 1'b1;
    wait (!apb_go);
    rd = apb_rdata;
  endtask

  task automatic apb_check(input logic [11:0] a);
    logic [31:0] rd;
    apb_read(a, rd);
  endtask

  event settings_ev;
  int   settings_checks;

  always @(settings_ev) begin : settings_check
    logic [15:0] max_count;
    int b;
    if (csr_global.own_mac !== {reg_model[A_OWN_MAC_HI[11:2]][15:0], reg_model[A_OWN_MAC_LO[11:2]]})
      `TB_ERR("OWN_MAC setting")
    if (csr_global.gw_mac !== {reg_model[A_GW_MAC_HI[11:2]][15:0], reg_model[A_GW_MAC_LO[11:2]]})
      `TB_ERR("GW_MAC setting")
    if (csr_global.own_ip !== reg_model[A_OWN_IP[11:2]]) `TB_ERR("OWN_IP setting")
    if (csr_global.own_port !== reg_model[A_OWN_PORT[11:2]][15:0]) `TB_ERR("OWN_PORT setting")
    if (csr_global.skew_window !== reg_model[A_SKEW[11:2]][15:0]) `TB_ERR("SKEW_WINDOW setting")
    if (csr_global.retx_timeout !== reg_model[A_TIMEOUT[11:2]][19:0])
      `TB_ERR("RETX_TIMEOUT setting")
    if (csr_global.retx_retries !== reg_model[A_LIMITS[11:2]][3:0]) `TB_ERR("RETX_RETRIES setting")
    max_count = reg_model[A_LIMITS[11:2]][31:16];
    if (max_count == 0) max_count = 1;
    if (csr_global.retx_max_count !== max_count) `TB_ERR("RETX_MAX_COUNT setting")
    for (int c = 0; c < NUM_CH; c++) begin
      b = (int'(A_CH) + 64 * c) / 4;
      if (csr_ch_cfg[c].enable !== reg_model[b][0] || csr_ch_cfg[c].learn !== reg_model[b][1] ||
          csr_ch_cfg[c].retx_en !== reg_model[b][2])
        `TB_ERR($sformatf("channel %0d CH_CTRL setting", c))
      if (csr_ch_cfg[c].group_ip !== reg_model[b+1]) `TB_ERR("CH_GROUP_IP setting")
      if (csr_ch_cfg[c].group_port !== reg_model[b+2][15:0]) `TB_ERR("CH_GROUP_PORT setting")
      if (csr_ch_cfg[c].server_ip !== reg_model[b+3]) `TB_ERR("CH_SERVER_IP setting")
      if (csr_ch_cfg[c].server_port !== reg_model[b+4][15:0]) `TB_ERR("CH_SERVER_PORT setting")
      if (csr_ch_cfg[c].hold_limit !== reg_model[b+5][10:0]) `TB_ERR("CH_HOLD_LIMIT setting")
      if (csr_ch_cfg[c].session !== {reg_model[b+6], reg_model[b+7], reg_model[b+8][31:16]})
        `TB_ERR($sformatf("channel %0d session setting", c))
      if (csr_ch_cfg[c].start !== {reg_model[b+10], reg_model[b+9]}) `TB_ERR("CH_START setting")
    end
    settings_checks++;
  end

  // every mapped register, and the unmapped words of the global and channel blocks
  task automatic sweep_read();
    for (int i = 0; i < NUM_GLOBAL_REGS; i++) apb_check(12'(4 * i));
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < NUM_CH_REGS; i++) apb_check(A_CH + 12'(64 * c + 4 * i));
    end
  endtask

  task automatic sweep_counters();
    for (int k = 0; k < NUM_CNT; k++) begin
      apb_check(A_CNT + 12'(8 * k));
      apb_check(A_CNT + 12'(8 * k + 4));
    end
  endtask

  task automatic ev_clear();
    for (int l = 0; l < NUM_LINE; l++) begin
      rx_cnt_ev[l]  = '0;
      seq_cnt_ev[l] = '0;
    end
    gcnt_ev = '0;
    lost_count = '0;
    drained = 1'b0;
  endtask

  // one event for one cycle, from the falling edge
  task automatic pulse(input int src, input int line, input int idx);
    case (src)
      0: rx_cnt_ev[line][idx] = 1'b1;
      1: seq_cnt_ev[line][idx] = 1'b1;
      2: gcnt_ev[idx] = 1'b1;
      default: drained = 1'b1;
    endcase
    lost_count = r64(rng_csr);
    @(negedge clk);
    ev_clear();
  endtask

  always @(negedge clk) begin
    if (ev_random) begin
      for (int l = 0; l < NUM_LINE; l++) begin
        rx_cnt_ev[l]  = LINE_CNT'(sparse(rng_ev, 3));
        seq_cnt_ev[l] = LINE_CNT'(sparse(rng_ev, 3));
      end
      gcnt_ev = GLOBAL_CNT'(sparse(rng_ev, 2));
      if (pct(rng_ev, 50)) lost_count = r64(rng_ev);
      else lost_count = 64'(xs(rng_ev) % 1000);
      drained = pct(rng_ev, 5);
    end
  end

  task automatic irq_case(input int src, input int line, input int idx, input int bit_set);
    logic [31:0] rd;
    pulse(src, line, idx);
    repeat (IRQ_SETTLE) @(negedge clk);
    apb_read(A_IRQ_STATUS, rd);
    if (bit_set >= 0 && rd[bit_set] !== 1'b1) `TB_ERR("interrupt cause not set")
    if (bit_set < 0 && rd != 0) `TB_ERR($sformatf("event %0d.%0d.%0d set a cause", src, line, idx))
    repeat (IRQ_SETTLE) @(negedge clk);
    if (irq !== (bit_set >= 0)) `TB_ERR("o_irq does not follow the status")
    apb_write(A_IRQ_STATUS, 32'hffff_ffff);
    repeat (IRQ_SETTLE) @(negedge clk);
    apb_check(A_IRQ_STATUS);
    if (irq !== 1'b0) `TB_ERR("o_irq high after the status was cleared")
  endtask

  task automatic csr_test();
    logic [31:0] rd;
    logic [31:0] base;
    logic [11:0] a;
    int k;
    int rw_addr[$];
    logic [NUM_IRQ-1:0] enable;

    // reset values, status inputs as driven
    sweep_read();
    sweep_counters();
    ->settings_ev;

    // every read/write register
    for (int i = 0; i < NUM_GLOBAL_REGS; i++) begin
      if (reg_kind(12'(4 * i)) == KIND_RW && 12'(4 * i) != A_CTRL) rw_addr.push_back(4 * i);
    end
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < NUM_CH_REGS; i++) begin
        if (reg_kind(A_CH + 12'(64 * c + 4 * i)) == KIND_RW)
          rw_addr.push_back(int'(A_CH) + 64 * c + 4 * i);
      end
    end
    for (int pass = 0; pass < 2; pass++) begin
      foreach (rw_addr[i]) apb_write(12'(rw_addr[i]), xs(rng_csr));
      apb_write(A_LIMITS, {16'h0000, 16'(xs(rng_csr))});
      repeat (2) @(negedge clk);
      ->settings_ev;
      sweep_read();
      apb_write(A_LIMITS, xs(rng_csr) | 32'h0001_0000);
      repeat (2) @(negedge clk);
      ->settings_ev;
    end

    // CTRL reads 0, and a write without CNT_CLR has no effect
    apb_write(A_CTRL, 32'hffff_fffd);
    apb_check(A_CTRL);

    // unmapped words and read-only registers
    for (int i = 0; i < 24; i++) begin
      case (i % 6)
        0: a = 12'h040 + 12'(4 * (xs(rng_csr) % 48));
        1: a = A_CNT + 12'(8 * NUM_CNT) + 12'(4 * (xs(rng_csr) % 368));
        2: a = A_CH + 12'(64 * (xs(rng_csr) % NUM_CH)) + 12'h02c;
        3: a = A_CH + 12'(64 * (xs(rng_csr) % NUM_CH)) + 12'h03c;
        4: a = A_CNT + 12'(4 * (xs(rng_csr) % (2 * NUM_CNT)));
        default: begin
          case (xs(
              rng_csr
          ) % 7)
            0: a = A_ID;
            1: a = A_PARAM;
            2: a = A_FREE_CELLS;
            3: a = A_HOLD_FREE;
            4: a = A_CH + 12'(64 * (xs(rng_csr) % NUM_CH)) + 12'h030;
            5: a = A_CH + 12'(64 * (xs(rng_csr) % NUM_CH)) + 12'h034;
            default: a = A_CH + 12'(64 * (xs(rng_csr) % NUM_CH)) + 12'h038;
          endcase
        end
      endcase
      apb_write(a, xs(rng_csr));
      apb_check(a);
    end
    sweep_read();
    ->settings_ev;

    // status inputs change
    for (int c = 0; c < NUM_CH; c++) begin
      ch_status[c].mode = mode_e'(xs(rng_csr) % 6);
      ch_status[c].draining = 1'(xs(rng_csr));
      ch_status[c].learned = 1'(xs(rng_csr));
      ch_status[c].held = HELD_W'(xs(rng_csr));
      ch_status[c].expected = r64(rng_csr);
    end
    for (int l = 0; l < NUM_LINE; l++) begin
      free_cells[l] = (CELL_W + 1)'(xs(rng_csr) % (BANK_CELLS + 1));
      hold_free[l]  = HOLD_CNT_W'(xs(rng_csr) % (HOLD_DEPTH + 1));
    end
    sweep_read();

    // interrupt causes, one at a time, with every cause enabled
    apb_write(A_IRQ_ENABLE, 32'h1f);
    apb_write(A_IRQ_STATUS, 32'hffff_ffff);
    repeat (IRQ_SETTLE) @(negedge clk);
    if (irq !== 1'b0) `TB_ERR("o_irq high with no cause")
    irq_case(2, 0, int'(CNT_REC_GAP), int'(IRQ_GAP));
    irq_case(2, 0, int'(CNT_REC_END), int'(IRQ_END));
    irq_case(3, 0, 0, int'(IRQ_DRAINED));
    for (int src = 0; src < 2; src++) begin
      for (int l = 0; l < NUM_LINE; l++) begin
        for (int i = 0; i < LINE_CNT; i++) begin
          if (i == int'(CNT_OVF_CELLS) || i == int'(CNT_OVF_HOLD)) begin
            irq_case(src, l, i, int'(IRQ_OVERFLOW));
          end else if (i >= CNT_ERR_TUSER && i <= CNT_ERR_SESSION) begin
            irq_case(src, l, i, int'(IRQ_ERROR));
          end else begin
            irq_case(src, l, i, -1);
          end
        end
      end
    end
    for (int i = 0; i < GLOBAL_CNT; i++) begin
      if (i != int'(CNT_REC_GAP) && i != int'(CNT_REC_END)) irq_case(2, 0, i, -1);
    end

    // an event and a clear of its bit in one cycle leave the bit set
    for (int i = 0; i < NUM_IRQ; i++) begin
      fork
        apb_write(A_IRQ_STATUS, 32'h1 << i);
        begin
          @(negedge clk);
          case (i)
            int'(IRQ_GAP): gcnt_ev[CNT_REC_GAP] = 1'b1;
            int'(IRQ_END): gcnt_ev[CNT_REC_END] = 1'b1;
            int'(IRQ_OVERFLOW): rx_cnt_ev[1][CNT_OVF_CELLS] = 1'b1;
            int'(IRQ_ERROR): seq_cnt_ev[0][CNT_ERR_SESSION] = 1'b1;
            default: drained = 1'b1;
          endcase
          @(negedge clk);
          ev_clear();
        end
      join
      irq_model[i] = 1'b1;
      repeat (IRQ_SETTLE) @(negedge clk);
      apb_check(A_IRQ_STATUS);
      apb_write(A_IRQ_STATUS, 32'h1f);
    end

    // enable masks the causes, W1C clears only the bits written 1
    for (int n = 0; n < 8; n++) begin
      enable = NUM_IRQ'(xs(rng_csr));
      apb_write(A_IRQ_ENABLE, 32'(enable));
      rx_cnt_ev[0][CNT_ERR_IPV4] = pct(rng_csr, 50);
      seq_cnt_ev[1][CNT_OVF_HOLD] = pct(rng_csr, 50);
      gcnt_ev[CNT_REC_GAP] = pct(rng_csr, 50);
      gcnt_ev[CNT_REC_END] = pct(rng_csr, 50);
      drained = pct(rng_csr, 50);
      @(negedge clk);
      ev_clear();
      repeat (IRQ_SETTLE) @(negedge clk);
      apb_check(A_IRQ_STATUS);
      if (irq !== |(irq_model & enable)) `TB_ERR("o_irq is not the OR of status and enable")
      apb_write(A_IRQ_STATUS, 32'h0);
      apb_check(A_IRQ_STATUS);
      apb_write(A_IRQ_STATUS, xs(rng_csr));
      repeat (IRQ_SETTLE) @(negedge clk);
      apb_check(A_IRQ_STATUS);
      if (irq !== |(irq_model & enable)) `TB_ERR("o_irq after a partial clear")
      apb_write(A_IRQ_STATUS, 32'h1f);
    end

    // both sources of a line counter in one cycle
    k = LINE_CNT + int'(CNT_DUPLICATE);
    repeat (4) @(negedge clk);
    apb_read(A_CNT + 12'(8 * k), base);
    rx_cnt_ev[1][CNT_DUPLICATE]  = 1'b1;
    seq_cnt_ev[1][CNT_DUPLICATE] = 1'b1;
    @(negedge clk);
    ev_clear();
    repeat (3) @(negedge clk);
    apb_read(A_CNT + 12'(8 * k), rd);
    if (rd != base + 2) `TB_ERR("two events of one counter in one cycle not both counted")

    // an event counts from the second cycle after it
    k = NUM_LINE * LINE_CNT + int'(CNT_REC_DATA);
    for (int d = 0; d < 4; d++) begin
      repeat (4) @(negedge clk);
      apb_read(A_CNT + 12'(8 * k), base);
      repeat (4) @(negedge clk);
      gcnt_ev[CNT_REC_DATA] = 1'b1;
      fork
        begin
          @(negedge clk);
          ev_clear();
        end
        begin
          repeat (d) @(negedge clk);
          apb_read(A_CNT + 12'(8 * k), rd);
        end
      join
      if (rd != base + ((d >= 2) ? 1 : 0))
        `TB_ERR($sformatf("event read %0d cycles after it: %0d, base %0d", d, rd, base))
    end

    // random events under reads, the held word and clears
    ev_random = 1'b1;
    for (int n = 0; n < CNT_RANDOM_READS; n++) begin
      k = int'(xs(rng_csr) % NUM_CNT);
      if (pct(rng_csr, 30)) k = NUM_LINE * LINE_CNT + int'(CNT_MSG_LOST);
      apb_check(A_CNT + 12'(8 * k));
      if (pct(rng_csr, 30)) repeat (int'(xs(rng_csr) % 4)) @(negedge clk);
      apb_check(A_CNT + 12'(8 * int'(xs(rng_csr) % NUM_CNT) + 4));
      if (pct(rng_csr, 3)) begin
        apb_write(A_CTRL, 32'h2);
        apb_check(A_CNT + 12'(8 * k + 4));
      end
    end
    ev_random = 1'b0;
    ev_clear();
    repeat (4) @(negedge clk);
    sweep_counters();
    apb_write(A_CTRL, 32'h2);
    sweep_counters();
    apb_write(A_IRQ_STATUS, 32'h1f);
    repeat (IRQ_SETTLE) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // reset with traffic in flight

  task automatic reset_test();
    // outputs valid and settings written
    tx_tready  = 1'b0;
    rec_tready = 1'b0;
    fork
      for (int i = 0; i < 4; i++) req_push(req_make(i));
      for (int i = 0; i < 4; i++) out_push(out_make(REC_DATA));
      begin
        apb_write(A_OWN_IP, 32'h0a0b_0c0d);
        apb_write(A_IRQ_ENABLE, 32'h1f);
        apb_write(A_CH + 12'h000, 32'h7);
        gcnt_ev[CNT_REC_GAP] = 1'b1;
        @(negedge clk);
        ev_clear();
      end
    join
    repeat (8) @(negedge clk);
    if (tx_tvalid !== 1'b1 || rec_tvalid !== 1'b1) `TB_ERR("no stalled output before reset")

    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (tx_tvalid !== 1'b0 || rec_tvalid !== 1'b0 || pready !== 1'b0 || pkt_valid !== 1'b0)
        `TB_ERR("outputs active in reset")
    end
    rst_n = 1'b1;
    for (int c = 0; c < 1024; c++) reg_model[c] = '0;

    // nothing leaves after reset, and the registers read their reset values
    tx_tready  = 1'b1;
    rec_tready = 1'b1;
    repeat (RESET_QUIET) begin
      @(negedge clk);
      if (tx_tvalid !== 1'b0 || rec_tvalid !== 1'b0 || pkt_valid !== 1'b0)
        `TB_ERR("output after reset")
    end
    if (irq !== 1'b0) `TB_ERR("o_irq after reset")
    sweep_read();
    sweep_counters();
    ->settings_ev;

    // and traffic runs again
    req_push(req_make(7));
    out_push(out_make(REC_DATA));
    out_push(out_make(REC_GAP));
    req_drain();
    out_drain();
  endtask

  // ---------------------------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_req = seed_of(1);
    rng_out = seed_of(2);
    rng_rd = seed_of(3);
    rng_csr = seed_of(4);
    rng_ev = seed_of(5);
    errors = 0;
    cycle = 0;
    mcycle = 0;
    req_frames = 0;
    req_replaced = 0;
    req_stalls = 0;
    out_next_cell = 0;
    out_beats = 0;
    out_stalls = 0;
    out_bubbles = 0;
    out_gapless = 1'b0;
    out_started = 1'b0;
    pay_min = MAX_PAYLOAD;
    pay_max = 0;
    pay_edge = 0;
    for (int t = 0; t < 4; t++) out_records[t] = 0;
    apb_accesses = 0;
    apb_errors = 0;
    cnt_two_source = 0;
    cnt_clears = 0;
    settings_checks = 0;
    apb_go = 1'b0;
    ev_random = 1'b0;
    for (int c = 0; c < 1024; c++) reg_model[c] = '0;

    req_valid = 1'b0;
    req = '0;
    tx_tready = 1'b0;
    req_global = '0;
    for (int c = 0; c < NUM_CH; c++) req_ch_cfg[c] = '0;
    rec_valid = 1'b0;
    rec = '0;
    rec_tready = 1'b0;
    rd_valid_pct = 100;
    rd_ready_pct = 100;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    ev_clear();
    for (int c = 0; c < NUM_CH; c++) begin
      ch_status[c].mode = mode_e'(xs(rng_csr) % 6);
      ch_status[c].draining = 1'(xs(rng_csr));
      ch_status[c].learned = 1'(xs(rng_csr));
      ch_status[c].held = HELD_W'(xs(rng_csr));
      ch_status[c].expected = r64(rng_csr);
    end
    for (int l = 0; l < NUM_LINE; l++) begin
      free_cells[l] = (CELL_W + 1)'(xs(rng_csr) % (BANK_CELLS + 1));
      hold_free[l]  = HOLD_CNT_W'(xs(rng_csr) % (HOLD_DEPTH + 1));
    end

    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    if (pready !== 1'b0) `TB_ERR("o_pready high in reset")
    if (tx_tvalid !== 1'b0 || rec_tvalid !== 1'b0) `TB_ERR("stream valid in reset")
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    fork
      req_test();
      out_test();
      csr_test();
    join
    reset_test();

    if ($test$plusargs("verbose")) begin
      $display("requests %0d replaced %0d stalls %0d", req_frames, req_replaced, req_stalls);
      $display("records data %0d gap %0d end %0d beats %0d stalls %0d payload %0d..%0d",
               out_records[REC_DATA], out_records[REC_GAP], out_records[REC_END], out_beats,
               out_stalls, pay_min, pay_max);
      $display("apb %0d errors %0d two-source %0d clears %0d", apb_accesses, apb_errors,
               cnt_two_source, cnt_clears);
    end
    if (req_replaced == 0) `TB_ERR("no request replaced")
    if (req_stalls == 0) `TB_ERR("request port never stalled")
    if (out_records[REC_DATA] == 0 || out_records[REC_GAP] == 0 || out_records[REC_END] == 0)
      `TB_ERR("a record type not seen")
    if (pay_min != 0 || pay_max != MAX_PAYLOAD || pay_edge == 0)
      `TB_ERR("payload sizes 0, 1, 64 and the largest not all seen")
    if (out_stalls == 0) `TB_ERR("record stream never stalled")
    if (cnt_two_source == 0) `TB_ERR("no counter with two events in one cycle")
    if (cnt_clears < 2) `TB_ERR("CNT_CLR not exercised")
    if (settings_checks < 5) `TB_ERR("settings outputs not checked")
    if (errors != 0) $fatal(1, "TEST FAILED seed=%0d errors=%0d", seed, errors);
    $display("TEST PASSED seed=%0d", seed);
    $finish;
  end

  // cycle watchdog
  initial begin
    #(10 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: run did not finish");
  end

endmodule
