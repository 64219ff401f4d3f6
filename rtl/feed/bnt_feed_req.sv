module bnt_feed_req
  import bnt_feed_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // settings
    input global_cfg_t i_global,
    input ch_cfg_t     i_ch_cfg[NUM_CH],

    // requests from the sequencer
    input  logic      i_req_valid,
    output logic      o_req_ready,
    input  retx_req_t i_req,

    // request frames
    output logic              o_tx_tvalid,
    input  logic              i_tx_tready,
    output logic [DATA_W-1:0] o_tx_tdata,
    output logic [KEEP_W-1:0] o_tx_tkeep,
    output logic              o_tx_tlast,

    output logic o_sent
);

  // request frame layout, byte offsets
  localparam int FR_DST_MAC = 0;
  localparam int FR_SRC_MAC = 6;
  localparam int FR_ETHERTYPE = 12;
  localparam int FR_IP_VER = 14;
  localparam int FR_IP_TOTAL = 16;
  localparam int FR_IP_ID = 18;
  localparam int FR_IP_FLAGS = 20;
  localparam int FR_IP_TTL = 22;
  localparam int FR_IP_PROTO = 23;
  localparam int FR_IP_CSUM = 24;
  localparam int FR_IP_SRC = 26;
  localparam int FR_IP_DST = 30;
  localparam int FR_UDP_SRC = 34;
  localparam int FR_UDP_DST = 36;
  localparam int FR_UDP_LEN = 38;
  localparam int FR_UDP_CSUM = 40;
  localparam int FR_SESSION = 42;
  localparam int FR_SEQ = 52;
  localparam int FR_COUNT = 60;
  localparam int FR_BYTES = 62;

  // fixed field values
  localparam int WORD_W = 16;
  localparam logic [WORD_W-1:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [WORD_W-1:0] IP_VER_IHL = 16'h4500;
  localparam logic [WORD_W-1:0] IP_TOTAL = 16'(FR_BYTES - FR_IP_VER);
  localparam logic [WORD_W-1:0] IP_ID = 16'h0000;
  localparam logic [WORD_W-1:0] IP_FLAGS_DF = 16'h4000;
  localparam logic [7:0] IP_TTL = 8'd64;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [WORD_W-1:0] UDP_LEN = 16'(FR_BYTES - FR_UDP_SRC);
  localparam logic [WORD_W-1:0] UDP_CSUM_NONE = 16'h0000;

  // the fixed words of the header, summed once
  localparam int SUM_W = WORD_W + 3;
  localparam logic [SUM_W-1:0] CSUM_FIXED = SUM_W'(IP_VER_IHL) + SUM_W'(IP_TOTAL) +
      SUM_W'(IP_ID) + SUM_W'(IP_FLAGS_DF) + SUM_W'({IP_TTL, IP_PROTO_UDP});
  localparam logic [KEEP_W-1:0] TX_KEEP = KEEP_W'((65'd1 << FR_BYTES) - 65'd1);

  // a channel in the pipeline, whose request is read from the table when the frame is formed
  typedef struct packed {
    logic [CH_W-1:0]   ch;
    logic [IP_W-1:0]   server_ip;
    logic [PORT_W-1:0] server_port;
    logic [IP_W-1:0]   own_ip;
  } job_t;

  // network order into a beat, the first byte of the field in the value's top bits
  function automatic logic [DATA_W-1:0] put_field(input logic [DATA_W-1:0] beat, input int offs,
                                                  input logic [SESSION_W-1:0] value,
                                                  input int bytes);
    logic [DATA_W-1:0] acc;
    acc = beat;
    for (int b = 0; b < bytes; b++) begin
      acc[8*(offs+b)+:8] = value[8*(bytes-1-b)+:8];
    end
    return acc;
  endfunction

  // newest request of each channel, pending when not yet picked
  logic      [NUM_CH-1:0] pend_r;
  retx_req_t              last_req_r [NUM_CH];

  logic      [NUM_CH-1:0] gnt;
  logic                   gnt_valid;
  logic      [  CH_W-1:0] gnt_idx;
  logic                   advance;
  logic                   pick;
  job_t                   pick_job;
  logic                   absorbed;

  // pipeline
  logic                   s1_valid_r;
  job_t                   s1_job_r;
  logic                   s2_valid_r;
  job_t                   s2_job_r;
  logic      [ SUM_W-1:0] s2_sum_r;
  retx_req_t              send_req;
  logic      [  WORD_W:0] fold;
  logic      [WORD_W-1:0] csum;
  logic      [DATA_W-1:0] frame;

  logic                   tx_valid_r;
  logic      [DATA_W-1:0] tx_data_r;

  // every push is taken
  assign o_req_ready = 1'b1;

  // the whole pipeline moves while the output is free or being taken
  assign advance = !tx_valid_r || i_tx_tready;
  assign pick = advance && gnt_valid;

  bnt_rr_arb #(
      .N(NUM_CH)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pend_r),
      .i_advance  (pick),
      .o_gnt      (gnt),
      .o_gnt_valid(gnt_valid),
      .o_gnt_idx  (gnt_idx)
  );

  // picked channel and its server
  always_comb begin
    pick_job = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (gnt[c]) begin
        pick_job.server_ip   = pick_job.server_ip | i_ch_cfg[c].server_ip;
        pick_job.server_port = pick_job.server_port | i_ch_cfg[c].server_port;
      end
    end
    pick_job.ch = gnt_idx;
    pick_job.own_ip = i_global.own_ip;
  end

  // A push for a channel that will sit in s1 or s2 after this edge needs no pick, because the
  // frame takes the channel's newest request when it leaves s2. A push in the cycle that its
  // channel leaves s2 comes too late for that frame and is left pending.
  always_comb begin
    absorbed = 1'b0;
    if (advance) begin
      absorbed = (pick && gnt_idx == i_req.ch) || (s1_valid_r && s1_job_r.ch == i_req.ch);
    end else begin
      absorbed = (s1_valid_r && s1_job_r.ch == i_req.ch) || (s2_valid_r && s2_job_r.ch == i_req.ch);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      if (pick) begin
        pend_r[gnt_idx] <= 1'b0;
      end
      if (i_req_valid && !absorbed) begin
        pend_r[i_req.ch] <= 1'b1;
      end
    end
  end

  // one register a channel, written by compare, because a written index would make synthesis
  // take the 32 requests for a RAM
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (i_req_valid && (i_req.ch == CH_W'(c))) begin
        last_req_r[c] <= i_req;
      end
    end
  end

  // valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      tx_valid_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= gnt_valid;
      s2_valid_r <= s1_valid_r;
      tx_valid_r <= s2_valid_r;
    end
  end

  // address words summed
  always_ff @(posedge i_clk) begin
    if (advance) begin
      s1_job_r <= pick_job;
      s2_job_r <= s1_job_r;
      s2_sum_r <= CSUM_FIXED + SUM_W'(s1_job_r.own_ip[31:16]) +
          SUM_W'(s1_job_r.own_ip[15:0]) + SUM_W'(s1_job_r.server_ip[31:16]) +
          SUM_W'(s1_job_r.server_ip[15:0]);
    end
  end

  // end-around carry folded twice, then complemented
  assign fold = (WORD_W + 1)'(s2_sum_r[WORD_W-1:0]) + (WORD_W + 1)'(s2_sum_r[SUM_W-1:WORD_W]);
  assign csum = ~(fold[WORD_W-1:0] + WORD_W'(fold[WORD_W]));

  // frame, with the channel's newest request
  assign send_req = last_req_r[s2_job_r.ch];

  always_comb begin
    frame = '0;
    frame = put_field(frame, FR_DST_MAC, SESSION_W'(i_global.gw_mac), MAC_W / 8);
    frame = put_field(frame, FR_SRC_MAC, SESSION_W'(i_global.own_mac), MAC_W / 8);
    frame = put_field(frame, FR_ETHERTYPE, SESSION_W'(ETHERTYPE_IPV4), 2);
    frame = put_field(frame, FR_IP_VER, SESSION_W'(IP_VER_IHL), 2);
    frame = put_field(frame, FR_IP_TOTAL, SESSION_W'(IP_TOTAL), 2);
    frame = put_field(frame, FR_IP_ID, SESSION_W'(IP_ID), 2);
    frame = put_field(frame, FR_IP_FLAGS, SESSION_W'(IP_FLAGS_DF), 2);
    frame = put_field(frame, FR_IP_TTL, SESSION_W'(IP_TTL), 1);
    frame = put_field(frame, FR_IP_PROTO, SESSION_W'(IP_PROTO_UDP), 1);
    frame = put_field(frame, FR_IP_CSUM, SESSION_W'(csum), 2);
    frame = put_field(frame, FR_IP_SRC, SESSION_W'(s2_job_r.own_ip), IP_W / 8);
    frame = put_field(frame, FR_IP_DST, SESSION_W'(s2_job_r.server_ip), IP_W / 8);
    frame = put_field(frame, FR_UDP_SRC, SESSION_W'(i_global.own_port), PORT_W / 8);
    frame = put_field(frame, FR_UDP_DST, SESSION_W'(s2_job_r.server_port), PORT_W / 8);
    frame = put_field(frame, FR_UDP_LEN, SESSION_W'(UDP_LEN), 2);
    frame = put_field(frame, FR_UDP_CSUM, SESSION_W'(UDP_CSUM_NONE), 2);
    frame = put_field(frame, FR_SESSION, send_req.session, SESSION_W / 8);
    frame = put_field(frame, FR_SEQ, SESSION_W'(send_req.seq), SEQ_W / 8);
    frame = put_field(frame, FR_COUNT, SESSION_W'(send_req.count), MSG_CNT_W / 8);
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      tx_data_r <= frame;
    end
  end

  assign o_tx_tvalid = tx_valid_r;
  assign o_tx_tdata  = tx_data_r;
  assign o_tx_tkeep  = TX_KEEP;
  assign o_tx_tlast  = 1'b1;
  assign o_sent      = tx_valid_r && i_tx_tready;

  // settings of the sequencer
  logic unused_global;
  assign unused_global = ^{i_global.skew_window, i_global.retx_timeout, i_global.retx_retries,
                           i_global.retx_max_count};

  // assertions
  a_tx_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_tx_tvalid && !i_tx_tready |=> o_tx_tvalid && $stable(
      o_tx_tdata
  ));
  a_pick_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> pend_r[gnt_idx]);
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt));
  a_once_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s2_valid_r |-> s1_job_r.ch != s2_job_r.ch);
  a_in_flight_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!s1_valid_r || !pend_r[s1_job_r.ch]) && (!s2_valid_r || !pend_r[s2_job_r.ch]));
  a_newest_of_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> send_req.ch == s2_job_r.ch);
  a_pad_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_tvalid |-> o_tx_tdata[DATA_W-1:8*FR_BYTES] == '0);

endmodule
