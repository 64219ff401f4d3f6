module tb_feed_rx;
  import bnt_feed_pkg::*;

  localparam int CLS_NONE = -1;
  localparam int ADM_NO = 0;
  localparam int ADM_YES = 1;
  localparam int ADM_ANY = 2;
  localparam logic [SEQ_W-1:0] E_HIGH = 64'h1000_0000_0000_0000;
  localparam logic [IP_W-1:0] OWN_IP = 32'h0a00_0001;
  localparam logic [PORT_W-1:0] OWN_PORT = 16'd40000;
  localparam int IDLE_LIMIT = 20000;
  localparam int RUN_FRAMES = 1500;
  localparam int LAT_MAX = 5;

  // cell admission cases: available in sub-banks 0 and 1, cells of the frame
  localparam int CELL_CASES[14][3] = '{
      '{0, 0, 0},
      '{0, 0, 1},
      '{1, 0, 1},
      '{0, 1, 1},
      '{1, 1, 2},
      '{2, 0, 2},
      '{0, 2, 2},
      '{2, 1, 3},
      '{1, 2, 3},
      '{1, 1, 3},
      '{12, 11, 23},
      '{11, 12, 23},
      '{11, 11, 23},
      '{12, 10, 23}
  };

  // random runs: frames, faults, gaps, ready, free delay, held cells, every channel taking frames
  localparam int RUNS[7][7] = '{
      '{RUN_FRAMES, 150, 0, 1000, 4, 0, 0},
      '{RUN_FRAMES, 300, 250, 1000, 20, 0, 0},
      '{RUN_FRAMES / 2, 100, 100, 1000, 10, 0, 1},
      '{RUN_FRAMES, 150, 0, 300, 150, 200, 0},
      '{RUN_FRAMES, 150, 100, 600, 60, 235, 0},
      '{RUN_FRAMES / 2, 0, 0, 100, 300, 0, 0},
      '{RUN_FRAMES / 2, 150, 0, 1000, 2, 0, 0}
  };

  // injected faults
  typedef enum int {
    F_NONE,
    F_TUSER,
    F_ETYPE,
    F_INNER,
    F_PROTO,
    F_VERSION,
    F_IHL,
    F_CKSUM,
    F_MF,
    F_OFFSET,
    F_TBIG,
    F_TSMALL,
    F_ULEN,
    F_SHORT,
    F_NOCH,
    F_NOACCEPT,
    F_SERVER,
    F_SESSION,
    F_DUP,
    F_DUP_EDGE,
    F_NUM
  } fault_e;

  // payload kinds
  localparam int K_DATA = 0;
  localparam int K_HEARTBEAT = 1;
  localparam int K_END = 2;

  // clock and reset
  logic clk;
  logic rst_n;
  logic rst_req;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  logic rx_tvalid;
  logic [DATA_W-1:0] rx_tdata;
  logic [KEEP_W-1:0] rx_tkeep;
  logic rx_tlast;
  logic rx_tuser;
  global_cfg_t global_cfg;
  ch_cfg_t ch_cfg[NUM_CH];
  ch_view_t ch_view[NUM_CH];
  logic rsv_valid;
  logic rsv_sub;
  logic [SUB_RSV_W-1:0] rsv_first;
  logic [SUB_RSV_W-1:0] rsv_second;
  logic [SUB_CNT_W-1:0] avail[NUM_SUB];
  logic ret_valid;
  logic [SUB_RSV_W-1:0] ret_cells[NUM_SUB];
  logic wr_valid;
  logic wr_sub;
  logic wr_first;
  logic [DATA_W-1:0] wr_data;
  logic [CELL_W-1:0] wr_cell;
  logic arr_valid;
  logic arr_ready;
  arrival_t arr;
  logic [LINE_CNT-1:0] cnt_ev;

  bnt_feed_rx #(
      .LINE(0)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rx_tvalid (rx_tvalid),
      .i_rx_tdata  (rx_tdata),
      .i_rx_tkeep  (rx_tkeep),
      .i_rx_tlast  (rx_tlast),
      .i_rx_tuser  (rx_tuser),
      .i_global    (global_cfg),
      .i_ch_cfg    (ch_cfg),
      .i_ch_view   (ch_view),
      .o_rsv_valid (rsv_valid),
      .o_rsv_sub   (rsv_sub),
      .o_rsv_first (rsv_first),
      .o_rsv_second(rsv_second),
      .i_avail     (avail),
      .o_ret_valid (ret_valid),
      .o_ret_cells (ret_cells),
      .o_wr_valid  (wr_valid),
      .o_wr_sub    (wr_sub),
      .o_wr_first  (wr_first),
      .o_wr_data   (wr_data),
      .i_wr_cell   (wr_cell),
      .o_arr_valid (arr_valid),
      .i_arr_ready (arr_ready),
      .o_arr       (arr),
      .o_cnt_ev    (cnt_ev)
  );

  // one frame and what it must come to
  class frame_c;
    int id;
    logic [7:0] bytes[$];
    bit tuser;
    fault_e fault;
    int cls;
    bit hdr_ok;
    bit drop;
    bit retx_cnt;
    int adm;
    arrival_t exp;
    int k;
    int w;
    int p0;
    int start_sub;
    int t_last;
    int lat;
    bit timed;
    bit counted;
    int t_arrival;
    bit ovf;
  endclass

  // a frame to build when the line reaches it
  typedef struct {
    bit vlan;
    int ihl;
    int pay;
    int pad;
    int kind;
    int ch;
    bit retx;
    fault_e fault;
    fault_e fault2;
    bit tuser;
    int cut;
    int adm;
  } req_t;

  // a written packet
  class pkt_c;
    int sub[$];
    int idx[$];
  endclass

  // frames to send, beats of the frame on the line
  req_t send_q[$];
  frame_c cur;
  int cur_beat;
  int gap;
  bit tb_sync;
  int resync_due;

  // expected events
  frame_c frame_q[$];
  frame_c arr_q[$];
  frame_c uncounted_q[$];
  frame_c rsv_q[$];
  frame_c ret_q[$];
  pkt_c pkt_q[$];
  pkt_c wr_pkt;

  // buffer model
  int m_free[NUM_SUB][$];
  int m_held[NUM_SUB][$];
  int m_rsv[NUM_SUB];
  logic [DATA_W-1:0] m_cell[NUM_SUB][SUB_CELLS];
  int free_due[$];
  int free_sub[$];
  int free_idx[$];

  // knobs, per mille unless named
  int p_gap;
  int p_frame_gap;
  int max_gap;
  int p_ready;
  int max_free_delay;
  bit strict;
  int adm_force;
  int next_id;

  // tallies
  int errors;
  int seed;
  bit trace;
  int cls_seen[LINE_CNT];
  int kind_seen[4];
  int shape_seen[2][16];
  int resyncs;
  int lat_seen[LAT_MAX+1];

  function automatic bit chance(input int per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  function automatic logic [DATA_W-1:0] rand_beat();
    logic [DATA_W-1:0] d;
    for (int w = 0; w < DATA_W / 32; w++) begin
      d[w*32+:32] = $urandom();
    end
    return d;
  endfunction

  // channel table
  function automatic void set_channels(input bit all_accept);
    global_cfg = '0;
    global_cfg.own_ip = OWN_IP;
    global_cfg.own_port = OWN_PORT;
    for (int c = 0; c < NUM_CH; c++) begin
      ch_cfg[c] = '0;
      ch_cfg[c].enable = 1'b1;
      ch_cfg[c].group_ip = 32'he000_0000 | (c << 8) | $urandom_range(255);
      ch_cfg[c].group_port = 16'(20000 + c);
      ch_cfg[c].server_ip = 32'h0a01_0000 + c;
      ch_cfg[c].server_port = 16'(30000 + c);
      ch_view[c] = '0;
      ch_view[c].accept = all_accept || (c % 8 != 5);
      ch_view[c].learn_any = (c % 6 == 1);
      ch_view[c].dup_check = (c % 3 == 0);
      ch_view[c].session = {$urandom(), $urandom(), 16'($urandom())};
      case ($urandom_range(
          2
      ))
        0: ch_view[c].expected = E_HIGH;
        1: ch_view[c].expected = 64'hc000_0000_0000_0000 + SEQ_W'($urandom());
        default: ch_view[c].expected = 64'h0000_0100_0000_0000 + SEQ_W'($urandom());
      endcase
    end
    // two channels share a feed, two share a server
    ch_cfg[21].group_ip = ch_cfg[20].group_ip;
    ch_cfg[21].group_port = ch_cfg[20].group_port;
    ch_cfg[23].server_ip = ch_cfg[22].server_ip;
    ch_cfg[23].server_port = ch_cfg[22].server_port;
  endfunction

  // frame bytes, zero past the end
  function automatic logic [7:0] fb(input frame_c f, input int i);
    return (i < f.bytes.size()) ? f.bytes[i] : 8'h00;
  endfunction

  function automatic logic [15:0] fb16(input frame_c f, input int i);
    return {fb(f, i), fb(f, i + 1)};
  endfunction

  function automatic void put16(input frame_c f, input int i, input logic [15:0] v);
    f.bytes[i]   = v[15:8];
    f.bytes[i+1] = v[7:0];
  endfunction

  function automatic void put32(input frame_c f, input int i, input logic [31:0] v);
    put16(f, i, v[31:16]);
    put16(f, i + 2, v[15:0]);
  endfunction

  function automatic logic [15:0] ip_sum(input frame_c f, input int h, input int ihl);
    int sum;
    sum = 0;
    for (int i = 0; i < 2 * ihl; i++) begin
      sum += int'(fb16(f, h + 2 * i));
    end
    while (sum > 32'hffff) begin
      sum = (sum & 32'hffff) + (sum >> 16);
    end
    return 16'(sum);
  endfunction

  // outcome from the interface rules, on the bytes as sent
  function automatic void classify(input frame_c f);
    int h;
    int ihl;
    int total;
    int u;
    int m;
    int len;
    int pick;
    bit proto_ok;
    bit ipv4_ok;
    bit frag;
    bit len_ok;
    bit short;
    bit feed;
    bit sess_ok;
    bit dup;
    bit retx;
    logic [IP_W-1:0] src;
    logic [IP_W-1:0] dst;
    logic [PORT_W-1:0] sport;
    logic [PORT_W-1:0] dport;
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0] seq;
    logic [MSG_CNT_W-1:0] count;
    int nbeats;
    int q;
    int tail;

    len = f.bytes.size();
    if (fb16(f, 12) == 16'h8100) begin
      h = 18;
      proto_ok = fb16(f, 16) == 16'h0800;
    end else begin
      h = 14;
      proto_ok = fb16(f, 12) == 16'h0800;
    end
    proto_ok = proto_ok && (fb(f, h + 9) == 8'd17);
    ihl = int'(fb(f, h) [3:0]);
    ipv4_ok = (fb(f, h) >> 4) == 8'd4 && ihl >= 5 && ip_sum(f, h, ihl) == 16'hffff;
    frag = fb(f, h + 6) [5] || ({fb(f, h + 6) [4:0], fb(f, h + 7)} != 13'd0);
    total = int'(fb16(f, h + 2));
    u = h + 4 * ihl;
    m = u + UDP_HDR_BYTES;
    len_ok = total <= IPV4_MAX_TOTAL && total >= 4 * ihl + 28 &&
        int'(fb16(f, u + 4)) == total - 4 * ihl;
    short = len < h + total;
    src = {fb16(f, h + 12), fb16(f, h + 14)};
    dst = {fb16(f, h + 16), fb16(f, h + 18)};
    sport = fb16(f, u);
    dport = fb16(f, u + 2);
    for (int i = 0; i < SESSION_W / 8; i++) begin
      session[SESSION_W-8*(i+1)+:8] = fb(f, m + i);
    end
    for (int i = 0; i < SEQ_W / 8; i++) begin
      seq[SEQ_W-8*(i+1)+:8] = fb(f, m + 10 + i);
    end
    count = fb16(f, m + 18);

    // lowest channel that takes the frame
    pick  = -1;
    feed  = 1'b0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      bit is_feed;
      bit is_retx;
      is_feed = dst == ch_cfg[c].group_ip && dport == ch_cfg[c].group_port;
      is_retx = dst == OWN_IP && dport == OWN_PORT && src == ch_cfg[c].server_ip &&
          sport == ch_cfg[c].server_port;
      if (ch_view[c].accept && (is_feed || is_retx)) begin
        pick = c;
        feed = is_feed;
      end
    end
    retx = !feed;
    sess_ok = pick >= 0 && (ch_view[pick].learn_any || session == ch_view[pick].session);
    dup = pick >= 0 && count != COUNT_HEARTBEAT && count != COUNT_END && ch_view[pick].dup_check &&
        (seq + SEQ_W'(count) <= ch_view[pick].expected);

    f.cls = CLS_NONE;
    if (f.tuser) begin
      f.cls = int'(CNT_ERR_TUSER);
    end else if (!proto_ok) begin
      f.cls = int'(CNT_ERR_PROTO);
    end else if (!ipv4_ok) begin
      f.cls = int'(CNT_ERR_IPV4);
    end else if (frag) begin
      f.cls = int'(CNT_ERR_FRAG);
    end else if (!len_ok || short) begin
      f.cls = int'(CNT_ERR_LENGTH);
    end else if (pick < 0) begin
      f.cls = int'(CNT_ERR_CHANNEL);
    end else if (!sess_ok) begin
      f.cls = int'(CNT_ERR_SESSION);
    end else if (dup) begin
      f.cls = int'(CNT_DUPLICATE);
    end
    f.hdr_ok = proto_ok && ipv4_ok && !frag && len_ok && pick >= 0 && sess_ok && !dup;
    f.drop = f.hdr_ok && (f.tuser || short);
    f.retx_cnt = pick >= 0 && retx && !f.tuser && proto_ok && ipv4_ok && !frag && len_ok && !short;

    // arrival of an admitted frame
    f.exp = '0;
    if (count == COUNT_HEARTBEAT) begin
      f.exp.kind = ARR_HEARTBEAT;
    end else if (count == COUNT_END) begin
      f.exp.kind = ARR_END;
    end else begin
      f.exp.kind = ARR_DATA;
    end
    f.exp.retx = retx;
    f.exp.ch = CH_W'(pick);
    f.exp.session = session;
    f.exp.seq = seq;
    f.exp.seq_end = (f.exp.kind == ARR_DATA) ? seq + SEQ_W'(count) : seq;
    f.exp.count = count;
    f.exp.pay_bytes = PAY_W'(total - 4 * ihl - 28);
    f.k = (f.exp.kind == ARR_DATA) ? (total - 4 * ihl - 28 + 63) / 64 : 0;
    f.p0 = m + MOLD_HDR_BYTES;
    nbeats = (len + 63) / 64;
    q = f.p0 / 64;
    f.w = (nbeats > q) ? ((nbeats - q < f.k) ? nbeats - q : f.k) : 0;
    // a cell that starts in the last beat behind another cell of the packet goes out a cycle
    // after it, and so does a one-beat frame
    tail = nbeats - 1 - q;
    f.lat = (nbeats == 1 || (tail >= 1 && tail < (total - 4 * ihl - 28 + 63) / 64)) ? 4 : 3;
    if (f.drop) begin
      f.exp.kind = ARR_DROP;
    end
  endfunction

  // build a frame from its request
  function automatic frame_c build(input req_t r);
    bit vlan;
    int ihl;
    int pay;
    int pad;
    int kind;
    bit retx;
    fault_e fault;
    fault_e fault2;
    bit has[F_NUM];
    frame_c f;
    int h;
    int total;
    int u;
    logic [MSG_CNT_W-1:0] count;
    logic [SEQ_W-1:0] seq;
    logic [SESSION_W-1:0] session;
    logic [15:0] v;
    int c;

    vlan = r.vlan;
    ihl = r.ihl;
    pay = r.pay;
    pad = r.pad;
    kind = r.kind;
    retx = r.retx;
    fault = r.fault;
    fault2 = r.fault2;
    foreach (has[i]) begin
      has[i] = (i == int'(fault)) || (i == int'(fault2));
    end
    f = new();
    f.id = next_id++;
    f.fault = fault;
    f.adm = r.adm;
    c = r.ch;
    if (has[F_NOACCEPT]) begin
      c = 5;
      retx = 1'b0;
    end else if (has[F_DUP] || has[F_DUP_EDGE]) begin
      c = 3 * $urandom_range(9);
      kind = K_DATA;
    end else if (has[F_SESSION]) begin
      c = 2;
    end
    for (int i = 0; i < 12; i++) begin
      f.bytes.push_back(8'($urandom()));
    end
    if (vlan) begin
      f.bytes.push_back(8'h81);
      f.bytes.push_back(8'h00);
      f.bytes.push_back(8'($urandom()));
      f.bytes.push_back(8'($urandom()));
    end
    f.bytes.push_back(8'h08);
    f.bytes.push_back(8'h00);
    h = f.bytes.size();
    total = 4 * ihl + 28 + pay;

    // ipv4
    f.bytes.push_back(8'h40 | 8'(ihl));
    f.bytes.push_back(8'($urandom()));
    f.bytes.push_back(8'(total >> 8));
    f.bytes.push_back(8'(total));
    f.bytes.push_back(8'($urandom()));
    f.bytes.push_back(8'($urandom()));
    f.bytes.push_back(chance(500) ? 8'h40 : 8'h00);
    f.bytes.push_back(8'h00);
    f.bytes.push_back(8'($urandom_range(1, 255)));
    f.bytes.push_back(8'd17);
    f.bytes.push_back(8'h00);
    f.bytes.push_back(8'h00);
    for (int i = 0; i < 8; i++) begin
      f.bytes.push_back(8'h00);
    end
    for (int i = 0; i < 4 * ihl - 20; i++) begin
      f.bytes.push_back(8'($urandom()));
    end
    u = f.bytes.size();

    // addresses and ports
    if (has[F_NOCH]) begin
      v = 16'($urandom());
      put32(f, h + 16, {16'hc0a8, v});
      put32(f, h + 12, $urandom());
    end else if (retx) begin
      put32(f, h + 16, OWN_IP);
      put32(f, h + 12, ch_cfg[c].server_ip);
    end else begin
      put32(f, h + 16, ch_cfg[c].group_ip);
      put32(f, h + 12, $urandom());
    end
    for (int i = 0; i < 8; i++) begin
      f.bytes.push_back(8'h00);
    end
    if (retx && !has[F_NOCH]) begin
      put16(f, u, has[F_SERVER] ? ch_cfg[c].server_port + 16'd100 : ch_cfg[c].server_port);
      put16(f, u + 2, OWN_PORT);
    end else begin
      put16(f, u, 16'($urandom()));
      put16(f, u + 2, has[F_NOCH] ? 16'd9 : ch_cfg[c].group_port);
    end
    put16(f, u + 4, 16'(total - 4 * ihl));
    put16(f, u + 6, 16'($urandom()));

    // moldudp64
    case (kind)
      K_HEARTBEAT: count = COUNT_HEARTBEAT;
      K_END: count = COUNT_END;
      default: count = chance(800) ? 16'($urandom_range(1, 40)) : 16'($urandom_range(1, 65534));
    endcase
    if (ch_view[c].dup_check) begin
      if (has[F_DUP]) begin
        seq = ch_view[c].expected - SEQ_W'(count) - SEQ_W'($urandom_range(0, 32'h7fff_ffff));
      end else if (has[F_DUP_EDGE]) begin
        seq = ch_view[c].expected - SEQ_W'(count);
      end else if (chance(200)) begin
        // one above the duplicate edge
        seq = ch_view[c].expected - SEQ_W'(count) + 1'b1;
      end else if (chance(200)) begin
        seq = {2'b10, 30'($urandom()), $urandom()};
        if (seq <= ch_view[c].expected) begin
          seq = ch_view[c].expected + 1'b1;
        end
      end else begin
        seq = ch_view[c].expected + SEQ_W'($urandom_range(0, 32'h7fff_ffff));
      end
    end else begin
      seq = {1'b0, 31'($urandom()), $urandom()};
    end
    session = ch_view[c].session;
    if (has[F_SESSION] || (ch_view[c].learn_any && chance(500))) begin
      session = session ^ (SESSION_W'(1) << $urandom_range(SESSION_W - 1));
    end
    for (int i = 0; i < SESSION_W / 8; i++) begin
      f.bytes.push_back(session[SESSION_W-8*(i+1)+:8]);
    end
    for (int i = 0; i < SEQ_W / 8; i++) begin
      f.bytes.push_back(seq[SEQ_W-8*(i+1)+:8]);
    end
    f.bytes.push_back(count[15:8]);
    f.bytes.push_back(count[7:0]);
    for (int i = 0; i < pay + pad; i++) begin
      f.bytes.push_back(8'($urandom()));
    end

    // header faults, then the checksum
    for (int n = 0; n < 2; n++) begin
      fault_e x;
      x = (n == 0) ? fault : fault2;
      case (x)
        F_ETYPE: put16(f, 12, vlan ? 16'h88a8 : 16'h86dd);
        F_INNER: put16(f, vlan ? 16 : 12, vlan ? (chance(500) ? 16'h8100 : 16'h86dd) : 16'h0806);
        F_PROTO: f.bytes[h+9] = chance(500) ? 8'd6 : 8'd1;
        F_VERSION: f.bytes[h] = {4'($urandom_range(0, 15)), 4'(ihl)};
        F_IHL: f.bytes[h] = 8'h40 | 8'($urandom_range(0, 4));
        F_MF: f.bytes[h+6] = f.bytes[h+6] | 8'h20;
        F_OFFSET: put16(f, h + 6, {f.bytes[h+6][7:5], 13'($urandom_range(1, 8191))});
        F_TBIG: put16(f, h + 2, 16'($urandom_range(IPV4_MAX_TOTAL + 1, 65535)));
        F_TSMALL: put16(f, h + 2, 16'($urandom_range(0, 4 * ihl + 27)));
        F_ULEN: put16(f, u + 4, 16'(total - 4 * ihl) ^ 16'($urandom_range(1, 65535)));
        default: ;
      endcase
    end
    if (has[F_VERSION] && (f.bytes[h] >> 4) == 8'd4) begin
      f.bytes[h] = 8'h60 | 8'(ihl);
    end
    put16(f, h + 10, ~ip_sum(f, h, int'(f.bytes[h][3:0])));
    if (has[F_CKSUM]) begin
      put16(f, h + 10, fb16(f, h + 10) ^ 16'($urandom_range(1, 65535)));
      if (ip_sum(f, h, ihl) == 16'hffff) begin
        put16(f, h + 10, fb16(f, h + 10) ^ 16'h0101);
      end
    end

    // frame end
    if (has[F_SHORT]) begin
      int keep_len;
      case ($urandom_range(
          2
      ))
        0: keep_len = $urandom_range(1, 70);
        1: keep_len = h + total - $urandom_range(1, 4);
        default: keep_len = $urandom_range(1, h + total - 1);
      endcase
      while (f.bytes.size() > keep_len) begin
        void'(f.bytes.pop_back());
      end
    end
    if (r.cut > 0) begin
      while (f.bytes.size() > r.cut) begin
        void'(f.bytes.pop_back());
      end
    end
    f.tuser = has[F_TUSER] || r.tuser;
    classify(f);
    return f;
  endfunction

  function automatic int rand_pay(input int ihl);
    int max_pay;
    max_pay = IPV4_MAX_TOTAL - 4 * ihl - 28;
    case ($urandom_range(
        9
    ))
      0: return $urandom_range(0, 3);
      1, 2: return $urandom_range(0, 130);
      3: return max_pay - $urandom_range(0, 70);
      4: return $urandom_range(0, max_pay);
      default: return $urandom_range(20, 250);
    endcase
  endfunction

  function automatic int rand_channel();
    int c;
    c = $urandom_range(NUM_CH - 1);
    if (!ch_view[c].accept) begin
      c = (c + 1) % NUM_CH;
    end
    return c;
  endfunction

  function automatic req_t req(input bit vlan, input int ihl, input int pay, input int pad,
                               input int kind, input int ch, input bit retx, input fault_e fault);
    req_t r;
    r.vlan = vlan;
    r.ihl = ihl;
    r.pay = pay;
    r.pad = pad;
    r.kind = kind;
    r.ch = ch;
    r.retx = retx;
    r.fault = fault;
    r.fault2 = F_NONE;
    r.tuser = 1'b0;
    r.cut = 0;
    r.adm = ADM_ANY;
    return r;
  endfunction

  function automatic req_t rand_req(input int p_fault);
    int ihl;
    fault_e fault;
    ihl   = chance(500) ? 5 : $urandom_range(5, 15);
    fault = F_NONE;
    if (chance(p_fault)) begin
      fault = fault_e'($urandom_range(1, F_NUM - 1));
    end
    return req(
        chance(
            300
        ),
        ihl,
        rand_pay(
            ihl
        ),
        chance(
            300
        ) ? $urandom_range(
            0, 130
        ) : 0,
        chance(
            850
        ) ? K_DATA : (chance(
            700
        ) ? K_HEARTBEAT : K_END),
        rand_channel(),
        chance(
            200
        ),
        fault
    );
  endfunction

  function automatic void queue_frame(input req_t r);
    r.adm = adm_force;
    if (r.adm == ADM_ANY && strict) begin
      r.adm = ADM_YES;
    end
    send_q.push_back(r);
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < NUM_SUB; s++) begin
      m_free[s].delete();
      m_held[s].delete();
      for (int i = 0; i < SUB_CELLS; i++) begin
        m_free[s].push_back(i);
      end
      m_free[s].shuffle();
      m_rsv[s] = 0;
    end
    free_due.delete();
    free_sub.delete();
    free_idx.delete();
    frame_q.delete();
    arr_q.delete();
    uncounted_q.delete();
    rsv_q.delete();
    ret_q.delete();
    pkt_q.delete();
    wr_pkt = null;
    tb_sync = 1'b0;
    resync_due = 0;
  endfunction

  // a frame starts on the line; a reset before its end clears what it expects
  function automatic void frame_start(input frame_c f);
    if (trace) begin
      $display("cycle %0d: frame %0d, %0d bytes, sync %b, class %s hdr_ok %b k %0d w %0d adm %0d",
               cycle, f.id, f.bytes.size(), tb_sync, cls_name(f.cls), f.hdr_ok, f.k, f.w, f.adm);
    end
    if (!tb_sync) begin
      return;
    end
    frame_q.push_back(f);
    if (f.hdr_ok && f.adm != ADM_NO) begin
      arr_q.push_back(f);
    end
    if (f.hdr_ok && f.adm == ADM_YES && f.k != 0) begin
      rsv_q.push_back(f);
      if (f.w != f.k) begin
        ret_q.push_back(f);
      end
    end
  endfunction

  // the first tlast after reset ends the discard
  function automatic void frame_end(input frame_c f);
    f.t_last = cycle;
    f.timed  = strict && (p_ready == 1000);
    if (!tb_sync) begin
      resync_due++;
      tb_sync = 1'b1;
    end
  endfunction

  // line driver
  task automatic drive_rx();
    rx_tvalid = 1'b0;
    rx_tdata  = rand_beat();
    rx_tkeep  = KEEP_W'({$urandom(), $urandom()});
    rx_tlast  = 1'($urandom());
    rx_tuser  = 1'($urandom());
    if (!rst_n) begin
      // beats during reset are not seen
      rx_tvalid = 1'($urandom());
      return;
    end
    if (gap > 0) begin
      gap--;
      return;
    end
    if (cur == null && send_q.size() != 0) begin
      cur = build(send_q.pop_front());
      cur_beat = 0;
      frame_start(cur);
    end
    if (cur == null) begin
      return;
    end
    rx_tvalid = 1'b1;
    rx_tkeep  = '0;
    rx_tdata  = '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (64 * cur_beat + i < cur.bytes.size()) begin
        rx_tdata[8*i+:8] = cur.bytes[64*cur_beat+i];
        rx_tkeep[i] = 1'b1;
      end else if (chance(500)) begin
        // bytes past tkeep carry anything
        rx_tdata[8*i+:8] = 8'($urandom());
      end
    end
    rx_tlast = 64 * (cur_beat + 1) >= cur.bytes.size();
    rx_tuser = rx_tlast ? cur.tuser : 1'($urandom());
    if (rx_tlast) begin
      frame_end(cur);
      cur = null;
      gap = chance(p_frame_gap) ? $urandom_range(1, max_gap) : 0;
    end else begin
      cur_beat++;
      gap = chance(p_gap) ? $urandom_range(1, max_gap) : 0;
    end
  endtask

  function automatic string cls_name(input int c);
    line_cnt_e e;
    if (c == CLS_NONE) begin
      return "none";
    end
    e = line_cnt_e'(c);
    return e.name();
  endfunction

  // counter events of one cycle
  task automatic check_counters();
    logic [LINE_CNT-1:0] classes;
    int got;
    frame_c f;

    if (cnt_ev[CNT_RESYNC]) begin
      if (resync_due == 0) begin
        $error("cycle %0d: RESYNC without a discard", cycle);
        errors++;
      end else begin
        resync_due--;
        resyncs++;
      end
    end
    classes = cnt_ev & ~(LINE_CNT'(1) << CNT_FRAMES) & ~(LINE_CNT'(1) << CNT_RESYNC) &
        ~(LINE_CNT'(1) << CNT_RETX);
    if (!cnt_ev[CNT_FRAMES]) begin
      if (classes != '0 || cnt_ev[CNT_RETX]) begin
        $error("cycle %0d: outcome events %b without FRAMES", cycle, cnt_ev);
        errors++;
      end
      return;
    end
    if ($countones(classes) > 1) begin
      $error("cycle %0d: %0d outcomes for one frame (%b)", cycle, $countones(classes), cnt_ev);
      errors++;
    end
    got = CLS_NONE;
    for (int i = 0; i < LINE_CNT; i++) begin
      if (classes[i]) begin
        got = i;
      end
    end
    if (frame_q.size() == 0) begin
      $error("cycle %0d: FRAMES with no frame ended", cycle);
      errors++;
      return;
    end
    f = frame_q.pop_front();
    f.counted = 1'b1;
    if (got != CLS_NONE) begin
      cls_seen[got]++;
    end
    if (f.hdr_ok && !f.drop && got == int'(CNT_OVF_CELLS) && f.adm != ADM_YES) begin
      f.ovf = 1'b1;
    end else if (f.hdr_ok && !f.drop && f.adm == ADM_NO) begin
      $error("cycle %0d: frame %0d counted %s, expected OVF_CELLS", cycle, f.id, cls_name(got));
      errors++;
    end else if (got != f.cls) begin
      $error("cycle %0d: frame %0d (fault %s, %0d bytes) counted %s, expected %s", cycle, f.id,
             f.fault.name(), f.bytes.size(), cls_name(got), cls_name(f.cls));
      errors++;
    end
    if (cnt_ev[CNT_RETX] != f.retx_cnt) begin
      $error("cycle %0d: frame %0d RETX %b, expected %b", cycle, f.id, cnt_ev[CNT_RETX],
             f.retx_cnt);
      errors++;
    end
  endtask

  // an arrival is counted at the latest in the next cycle
  task automatic check_uncounted();
    frame_c f;

    while (uncounted_q.size() != 0) begin
      f = uncounted_q.pop_front();
      if (!f.counted) begin
        $error("cycle %0d: arrival of frame %0d at cycle %0d with no counter event by now", cycle,
               f.id, f.t_arrival);
        errors++;
      end
    end
  endtask

  // admission and cell writes
  task automatic check_buffer();
    frame_c f;
    int sub;
    int idx;

    if (rsv_valid) begin
      if (int'(rsv_first) > int'(avail[rsv_sub]) || int'(rsv_second) > int'(avail[!rsv_sub])) begin
        $error("cycle %0d: reservation %0d+%0d over avail %0d/%0d", cycle, rsv_first, rsv_second,
               avail[0], avail[1]);
        errors++;
      end
      if (rsv_sub != (avail[1] > avail[0])) begin
        $error("cycle %0d: start sub-bank %0d with avail %0d/%0d", cycle, rsv_sub, avail[0],
               avail[1]);
        errors++;
      end
      m_rsv[rsv_sub] += int'(rsv_first);
      m_rsv[!rsv_sub] += int'(rsv_second);
      if (strict) begin
        if (rsv_q.size() == 0) begin
          $error("cycle %0d: reservation not expected", cycle);
          errors++;
        end else begin
          f = rsv_q.pop_front();
          f.start_sub = int'(rsv_sub);
          if (int'(rsv_first) != (f.k + 1) / 2 || int'(rsv_second) != f.k / 2) begin
            $error("cycle %0d: frame %0d reserves %0d+%0d for %0d cells", cycle, f.id, rsv_first,
                   rsv_second, f.k);
            errors++;
          end
        end
      end
    end

    if (wr_valid) begin
      sub = int'(wr_sub);
      if (m_rsv[sub] <= 0 || m_free[sub].size() == 0) begin
        $error("cycle %0d: write to sub-bank %0d without a reserved cell", cycle, sub);
        errors++;
      end else begin
        idx = m_free[sub].pop_front();
        m_rsv[sub]--;
        m_cell[sub][idx] = wr_data;
        if (int'(wr_cell) != (sub << SUB_IDX_W | idx)) begin
          $error("cycle %0d: testbench cell model out of step", cycle);
          errors++;
        end
        if (wr_first) begin
          wr_pkt = new();
          pkt_q.push_back(wr_pkt);
        end else if (wr_pkt == null || wr_pkt.sub[$] == sub) begin
          $error("cycle %0d: write does not continue a packet on the other sub-bank", cycle);
          errors++;
        end
        if (wr_pkt != null) begin
          wr_pkt.sub.push_back(sub);
          wr_pkt.idx.push_back(idx);
        end
      end
    end

    if (ret_valid) begin
      for (int s = 0; s < NUM_SUB; s++) begin
        m_rsv[s] -= int'(ret_cells[s]);
        if (m_rsv[s] < 0) begin
          $error("cycle %0d: return of %0d cells beyond the reservation", cycle, ret_cells[s]);
          errors++;
        end
      end
      if (strict) begin
        if (ret_q.size() == 0) begin
          $error("cycle %0d: return not expected", cycle);
          errors++;
        end else begin
          f = ret_q.pop_front();
          if (int'(ret_cells[f.start_sub]) != (f.k + 1) / 2 - (f.w + 1) / 2 ||
              int'(ret_cells[1-f.start_sub]) != f.k / 2 - f.w / 2) begin
            $error("cycle %0d: frame %0d returns %0d/%0d of %0d cells with %0d written", cycle,
                   f.id, ret_cells[0], ret_cells[1], f.k, f.w);
            errors++;
          end
        end
      end
    end
  endtask

  function automatic bit arr_match(input frame_c f, input arrival_t a);
    return a.kind == f.exp.kind && a.retx == f.exp.retx && a.ch == f.exp.ch &&
        a.session == f.exp.session && a.seq == f.exp.seq && a.seq_end == f.exp.seq_end &&
        a.count == f.exp.count && a.pay_bytes == f.exp.pay_bytes && int'(a.cells) == f.w;
  endfunction

  // an arrival taken by the sequencer
  task automatic check_arrival();
    frame_c f;
    pkt_c p;
    int avail_bytes;
    int cell_n;
    logic [7:0] b;

    f = null;
    while (arr_q.size() != 0) begin
      f = arr_q.pop_front();
      if (f.ovf || (f.drop && f.w == 0)) begin
        f = null;
        continue;
      end
      if (arr_match(f, arr)) begin
        break;
      end
      if (f.drop && f.adm == ADM_ANY) begin
        f = null;
        continue;
      end
      $error(
          "cycle %0d: arrival kind %s ch %0d seq %h count %0d cells %0d, expected frame %0d %s ch %0d seq %h count %0d cells %0d",
          cycle, arr.kind.name(), arr.ch, arr.seq, arr.count, arr.cells, f.id, f.exp.kind.name(),
          f.exp.ch, f.exp.seq, f.exp.count, f.w);
      errors++;
      break;
    end
    if (f == null) begin
      $error("cycle %0d: arrival with no frame to match", cycle);
      errors++;
      return;
    end
    kind_seen[arr.kind]++;
    // latency from the last beat, with the arrivals taken at once
    if (f.timed && p_ready == 1000) begin
      if (cycle - f.t_last != f.lat) begin
        $error("cycle %0d: frame %0d arrives %0d cycles after its last beat, expected %0d", cycle,
               f.id, cycle - f.t_last, f.lat);
        errors++;
      end else begin
        lat_seen[cycle-f.t_last]++;
      end
    end
    // the counter events are registered, so they can follow an arrival offered at once
    if (!f.counted) begin
      f.t_arrival = cycle;
      uncounted_q.push_back(f);
    end
    if (arr.cells == '0) begin
      if (arr.first_cell != '0) begin
        $error("cycle %0d: first cell %0d with no cell", cycle, arr.first_cell);
        errors++;
      end
      return;
    end
    if (pkt_q.size() == 0) begin
      $error("cycle %0d: arrival of frame %0d with no cell written", cycle, f.id);
      errors++;
      return;
    end
    p = pkt_q.pop_front();
    if (p.sub.size() != int'(arr.cells) || int'(arr.first_cell) != (p.sub[0] << SUB_IDX_W | p.idx[0]))
        begin
      $error("cycle %0d: frame %0d arrival %0d cells from %0d, written %0d from %0d", cycle, f.id,
             arr.cells, arr.first_cell, p.sub.size(), p.sub[0] << SUB_IDX_W | p.idx[0]);
      errors++;
    end
    if (strict && p.sub[0] != f.start_sub) begin
      $error("cycle %0d: frame %0d starts on sub-bank %0d, reserved %0d", cycle, f.id, p.sub[0],
             f.start_sub);
      errors++;
    end

    // payload from byte 0 of the first cell; a cut frame is checked as far as it goes
    avail_bytes = f.bytes.size() - f.p0;
    if (avail_bytes > int'(f.exp.pay_bytes)) begin
      avail_bytes = int'(f.exp.pay_bytes);
    end
    for (int i = 0; i < avail_bytes; i++) begin
      cell_n = i / 64;
      if (cell_n >= p.sub.size()) begin
        break;
      end
      b = m_cell[p.sub[cell_n]][p.idx[cell_n]][8*(i%64)+:8];
      if (b !== f.bytes[f.p0+i]) begin
        $error("cycle %0d: frame %0d payload byte %0d is %h, expected %h (start %0d)", cycle, f.id,
               i, b, f.bytes[f.p0+i], f.p0);
        errors++;
        break;
      end
    end

    // cells go back to the pool some time later
    for (int c = 0; c < p.sub.size(); c++) begin
      free_due.push_back(cycle + $urandom_range(0, max_free_delay));
      free_sub.push_back(p.sub[c]);
      free_idx.push_back(p.idx[c]);
    end
  endtask

  function automatic void do_frees();
    for (int i = free_due.size() - 1; i >= 0; i--) begin
      if (free_due[i] <= cycle) begin
        m_free[free_sub[i]].push_back(free_idx[i]);
        free_due.delete(i);
        free_sub.delete(i);
        free_idx.delete(i);
      end
    end
  endfunction

  // the cycle process drives, checks and then wakes the sequence
  event stepped;
  event drained;
  bit   drain_req;
  int   drain_wait;
  int   quiet;

  initial begin : cycle_proc
    #2;
    forever begin
      rst_n = rst_req;
      drive_rx();
      for (int s = 0; s < NUM_SUB; s++) begin
        avail[s] = SUB_CNT_W'(m_free[s].size() - m_rsv[s]);
      end
      arr_ready = chance(p_ready);
      wr_cell   = {wr_sub, SUB_IDX_W'((m_free[wr_sub].size() != 0) ? m_free[wr_sub][0] : 0)};
      #1;
      if (!rst_n) begin
        model_reset();
      end else begin
        check_counters();
        check_uncounted();
        check_buffer();
        if (arr_valid && arr_ready) begin
          check_arrival();
        end
        do_frees();
      end
      if (drain_req) begin
        quiet = idle() ? quiet + 1 : 0;
        drain_wait++;
        if (drain_wait > IDLE_LIMIT) begin
          $fatal(1, "cycle %0d: no progress, %0d to send, %0d frames and %0d arrivals open", cycle,
                 send_q.size(), frame_q.size(), arr_q.size());
        end
        if (quiet >= 8) begin
          idle_checks();
          drain_req = 1'b0;
          drain_wait = 0;
          quiet = 0;
          ->drained;
        end
      end
      if (trace && rst_n) begin
        $display("cycle %0d: rx %b/%b rsv %b wr %b/%b ret %b arr %b/%b cnt %b", cycle, rx_tvalid,
                 rx_tlast, rsv_valid, wr_valid, wr_first, ret_valid, arr_valid, arr_ready, cnt_ev);
      end
      ->stepped;
      @(posedge clk);
      #1;
      cycle++;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  function automatic bit idle();
    return send_q.size() == 0 && cur == null && frame_q.size() == 0 && !arr_valid &&
        free_due.size() == 0 && resync_due == 0;
  endfunction

  // run until every frame has ended and been taken
  // every reservation used or returned, every admitted frame taken
  function automatic void idle_checks();
    frame_c f;
    for (int s = 0; s < NUM_SUB; s++) begin
      if (m_rsv[s] != 0) begin
        $error("cycle %0d: %0d cells of sub-bank %0d still reserved", cycle, m_rsv[s], s);
        errors++;
        m_rsv[s] = 0;
      end
    end
    while (arr_q.size() != 0) begin
      f = arr_q.pop_front();
      if (!f.ovf && !(f.drop && (f.w == 0 || f.adm == ADM_ANY))) begin
        $error("frame %0d (%s) admitted but no arrival", f.id, f.exp.kind.name());
        errors++;
      end
    end
    if (pkt_q.size() != 0 || rsv_q.size() != 0 || ret_q.size() != 0) begin
      $error("cycle %0d: %0d packets, %0d reservations, %0d returns left over", cycle,
             pkt_q.size(), rsv_q.size(), ret_q.size());
      errors++;
      pkt_q.delete();
      rsv_q.delete();
      ret_q.delete();
    end
  endfunction

  // run until every frame has ended and been taken
  task automatic drain();
    drain_req = 1'b1;
    @(drained);
  endtask

  task automatic set_knobs(input int gaps, input int ready, input int free_delay);
    p_gap = gaps;
    p_frame_gap = gaps;
    max_gap = 3;
    p_ready = ready;
    max_free_delay = free_delay;
  endtask

  task automatic do_reset(input int n);
    rst_req = 1'b0;
    for (int i = 0; i < n; i++) begin
      step();
    end
    rst_req = 1'b1;
  endtask

  // every header shape, payload offset and end
  task automatic sweep_shapes(input int gaps);
    int pays[$];
    int max_pay;
    set_knobs(gaps, 1000, 2);
    for (int vlan = 0; vlan < 2; vlan++) begin
      for (int ihl = 5; ihl <= 15; ihl++) begin
        max_pay = IPV4_MAX_TOTAL - 4 * ihl - 28;
        pays = '{0, 1, 2, 3, 20, 42, 43, 63, 64, 65, 106, 127, 128, 129, 191, 192, 193};
        pays.push_back(max_pay);
        pays.push_back(max_pay - 1);
        pays.push_back($urandom_range(0, max_pay));
        foreach (pays[i]) begin
          queue_frame(req(
                      vlan[0],
                      ihl,
                      pays[i],
                      chance(
                          400
                      ) ? $urandom_range(
                          1, 140
                      ) : 0,
                      K_DATA,
                      rand_channel(),
                      chance(
                          200
                      ),
                      F_NONE
                      ));
          shape_seen[vlan][ihl]++;
        end
        queue_frame(
            req(vlan[0], ihl, 0, $urandom_range(0, 3), K_HEARTBEAT, rand_channel(), 1'b0, F_NONE));
        queue_frame(req(vlan[0], ihl, 0, 0, K_END, rand_channel(), 1'b1, F_NONE));
      end
    end
    // past the beat count
    queue_frame(req(1'b0, 5, 100, 4200, K_DATA, rand_channel(), 1'b0, F_NONE));
    queue_frame(req(1'b1, 15, 1412, 4000, K_DATA, rand_channel(), 1'b0, F_NONE));
    drain();
  endtask

  // every fault on the shapes
  task automatic sweep_faults(input int gaps);
    set_knobs(gaps, 1000, 2);
    for (int f = 1; f < F_NUM; f++) begin
      for (int n = 0; n < 24; n++) begin
        queue_frame(req(
                    chance(
                        400
                    ),
                    (n < 12) ? 5 : $urandom_range(
                        5, 15
                    ),
                    rand_pay(
                        5
                    ),
                    chance(
                        300
                    ) ? $urandom_range(
                        0, 64
                    ) : 0,
                    chance(
                        800
                    ) ? K_DATA : K_HEARTBEAT,
                    rand_channel(),
                    chance(
                        300
                    ),
                    fault_e'(f)
                    ));
      end
    end
    drain();
  endtask

  // frames with several faults take the first row that applies
  task automatic sweep_double_faults();
    req_t r;
    int   ihl;
    set_knobs(200, 1000, 2);
    for (int n = 0; n < 600; n++) begin
      ihl = $urandom_range(5, 15);
      r = req(chance(400), ihl, rand_pay(ihl), 0, K_DATA, rand_channel(), chance(300), F_NONE);
      r.fault = fault_e'($urandom_range(2, F_NUM - 1));
      r.fault2 = fault_e'($urandom_range(2, F_NUM - 1));
      r.tuser = chance(200);
      r.cut = chance(300) ? $urandom_range(1, 200) : 0;
      queue_frame(r);
    end
    drain();
  endtask

  // one-beat frames back to back
  task automatic burst_short();
    req_t r;
    set_knobs(0, 1000, 2);
    for (int n = 0; n < 400; n++) begin
      case ($urandom_range(
          4
      ))
        0:
        r = req(1'b0, 5, 0, $urandom_range(0, 2), K_HEARTBEAT, rand_channel(), chance(300), F_NONE);
        1: r = req(1'b0, 5, 0, 0, K_END, rand_channel(), chance(300), F_NONE);
        2: r = req(1'b0, 5, $urandom_range(0, 2), 0, K_DATA, rand_channel(), chance(300), F_NONE);
        3: begin
          r = req(1'b0, 5, $urandom_range(0, 300), 0, K_DATA, rand_channel(), 1'b0, F_NONE);
          r.cut = $urandom_range(1, 64);
        end
        default: begin
          r = req(
              1'b0,
              5,
              $urandom_range(
                  0, 2
              ),
              0,
              K_DATA,
              rand_channel(),
              1'b0,
              fault_e'($urandom_range(
                  1, F_NUM - 1))
          );
          r.cut = chance(500) ? $urandom_range(1, 64) : 0;
        end
      endcase
      r.tuser = chance(100);
      queue_frame(r);
    end
    drain();
  endtask

  // arrival slots: with the sequencer stalled, frames past the free slots are refused
  task automatic slot_pressure();
    set_knobs(0, 0, 0);
    for (int n = 0; n < ARR_DEPTH + 5; n++) begin
      adm_force = (n < ARR_DEPTH) ? ADM_YES : ADM_NO;
      queue_frame(req(
                  chance(
                      300
                  ),
                  5,
                  $urandom_range(
                      0, 200
                  ),
                  0,
                  chance(
                      800
                  ) ? K_DATA : K_HEARTBEAT,
                  rand_channel(),
                  1'b0,
                  F_NONE
                  ));
      adm_force = ADM_ANY;
    end
    while (send_q.size() != 0 || cur != null || frame_q.size() != 0) begin
      step();
    end
    for (int i = 0; i < 50; i++) begin
      step();
    end
    set_knobs(0, 1000, 0);
    drain();
  endtask

  // cell admission against the sub-bank counts
  task automatic cell_pressure(input int a0, input int a1, input int k);
    int start;
    bit fits;
    int pay;
    set_knobs(0, 1000, 0);
    drain();
    for (int s = 0; s < NUM_SUB; s++) begin
      while (m_free[s].size() > ((s == 0) ? a0 : a1)) begin
        m_held[s].push_back(m_free[s].pop_front());
      end
    end
    start = (a1 > a0) ? 1 : 0;
    fits = (((start == 1) ? a1 : a0) >= (k + 1) / 2) && (((start == 1) ? a0 : a1) >= k / 2);
    pay = (k == 0) ? 0 : 64 * (k - 1) + $urandom_range(1, 64);
    adm_force = fits ? ADM_YES : ADM_NO;
    queue_frame(req(chance(300), $urandom_range(5, 7), pay, 0, K_DATA, rand_channel(), 1'b0, F_NONE
                ));
    adm_force = ADM_ANY;
    drain();
    for (int s = 0; s < NUM_SUB; s++) begin
      while (m_held[s].size() != 0) begin
        m_free[s].push_back(m_held[s].pop_front());
      end
    end
  endtask

  // random traffic
  task automatic random_run(input int frames, input int p_fault, input int gaps, input int ready,
                            input int free_delay, input int hold);
    set_knobs(gaps, ready, free_delay);
    for (int s = 0; s < NUM_SUB; s++) begin
      for (int i = 0; i < hold; i++) begin
        m_held[s].push_back(m_free[s].pop_front());
      end
    end
    for (int n = 0; n < frames; n++) begin
      queue_frame(rand_req(p_fault));
      while (send_q.size() > 4) begin
        step();
      end
    end
    drain();
    for (int s = 0; s < NUM_SUB; s++) begin
      while (m_held[s].size() != 0) begin
        m_free[s].push_back(m_held[s].pop_front());
      end
    end
  endtask

  // resynchronisation after reset
  task automatic reset_cases();
    set_knobs(0, 1000, 0);

    // idle at reset: the next frame is dropped
    do_reset(2);
    queue_frame(rand_req(0));
    queue_frame(rand_req(0));
    drain();
    if (resyncs == 0) begin
      $error("no RESYNC after an idle reset");
      errors++;
    end

    // a frame in the first cycle after reset
    rst_req = 1'b0;
    step();
    queue_frame(req(1'b0, 5, 300, 0, K_DATA, rand_channel(), 1'b0, F_NONE));
    queue_frame(req(1'b0, 5, 10, 0, K_DATA, rand_channel(), 1'b0, F_NONE));
    rst_req = 1'b1;
    drain();

    // reset in the middle of a long frame, and among one-beat frames
    for (int n = 0; n < 3; n++) begin
      queue_frame(req(1'b1, 9, 1000, 0, K_DATA, rand_channel(), 1'b0, F_NONE));
      queue_frame(rand_req(0));
      for (int i = 0; i < 6 + n; i++) begin
        step();
      end
      do_reset(1 + n);
      drain();
    end
    for (int n = 0; n < 20; n++) begin
      queue_frame(req(1'b0, 5, 0, 0, K_HEARTBEAT, rand_channel(), 1'b0, F_NONE));
    end
    for (int i = 0; i < 9; i++) begin
      step();
    end
    do_reset(1);
    drain();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    errors = 0;
    cycle = 0;
    next_id = 0;
    resyncs = 0;
    cur = null;
    gap = 0;
    strict = 1'b1;
    adm_force = ADM_ANY;
    drain_req = 1'b0;
    drain_wait = 0;
    quiet = 0;
    foreach (cls_seen[i]) cls_seen[i] = 0;
    foreach (kind_seen[i]) kind_seen[i] = 0;
    foreach (lat_seen[i]) lat_seen[i] = 0;
    set_channels(1'b0);
    set_knobs(0, 1000, 0);
    model_reset();
    rst_req = 1'b0;
    for (int i = 0; i < 3; i++) begin
      step();
    end
    rst_req = 1'b1;

    // the first frame after reset is discarded
    queue_frame(rand_req(0));
    drain();

    reset_cases();

    // directed: shapes and faults, without and with gaps
    for (int g = 0; g < 2; g++) begin
      sweep_shapes(300 * g);
    end
    for (int g = 0; g < 2; g++) begin
      sweep_faults(300 * g);
    end
    sweep_double_faults();
    burst_short();

    // admission against the buffer and the arrival slots
    slot_pressure();
    for (int n = 0; n < $size(CELL_CASES) + 20; n++) begin
      if (n < $size(CELL_CASES)) begin
        cell_pressure(CELL_CASES[n][0], CELL_CASES[n][1], CELL_CASES[n][2]);
      end else begin
        cell_pressure($urandom_range(0, 14), $urandom_range(0, 14), $urandom_range(0, 23));
      end
    end

    // random traffic, back to back and with gaps, then with back-pressure and short buffers,
    // where a good frame may be refused
    for (int n = 0; n < $size(RUNS); n++) begin
      set_channels(RUNS[n][6] != 0);
      strict = (RUNS[n][3] == 1000);
      random_run(RUNS[n][0], RUNS[n][1], RUNS[n][2], RUNS[n][3], RUNS[n][4], RUNS[n][5]);
    end
    set_channels(1'b0);
    strict = 1'b1;

    // exercised
    for (int c = int'(CNT_DUPLICATE); c <= int'(CNT_OVF_CELLS); c++) begin
      if (cls_seen[c] == 0) begin
        $error("outcome %s not exercised", cls_name(c));
        errors++;
      end
    end
    for (int k = 0; k < 4; k++) begin
      if (kind_seen[k] == 0) begin
        $error("arrival kind %0d not exercised", k);
        errors++;
      end
    end
    $display("frames %0d, resyncs %0d, arrivals data %0d heartbeat %0d end %0d drop %0d", next_id,
             resyncs, kind_seen[ARR_DATA], kind_seen[ARR_HEARTBEAT], kind_seen[ARR_END],
             kind_seen[ARR_DROP]);
    $display("arrival latency from the last beat: 3 %0d, 4 %0d, 5 %0d", lat_seen[3], lat_seen[4],
             lat_seen[5]);
    if (lat_seen[3] == 0 || lat_seen[4] == 0) begin
      $error("arrivals 3 and 4 cycles after the last beat not both seen");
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
    #(10 * 2000000);
    $fatal(1, "watchdog: run did not finish");
  end

endmodule
