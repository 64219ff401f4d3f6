module bnt_feed_rx_parse
  import bnt_feed_pkg::*;
#(
    parameter int BEAT_IDX_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // beats
    input logic              i_start,
    input logic [DATA_W-1:0] i_data,
    input logic [DATA_W-1:0] i_prev,
    input logic              i_hdr,
    input logic              i_hdr_single,

    // frame shape, from beat 0
    output logic                   o_pay_beat,
    output logic [BEAT_OFFS_W-1:0] o_pay_byte,
    output logic [    NCELL_W-1:0] o_cells,
    output logic [ BEAT_IDX_W-1:0] o_need_beat,
    output logic [BEAT_OFFS_W-1:0] o_need_byte,

    // fields at header time
    output logic [     IP_W-1:0] o_src_ip,
    output logic [     IP_W-1:0] o_dst_ip,
    output logic [   PORT_W-1:0] o_src_port,
    output logic [   PORT_W-1:0] o_dst_port,
    output logic [SESSION_W-1:0] o_session,
    output logic [    SEQ_W-1:0] o_seq,
    output logic [MSG_CNT_W-1:0] o_count,

    // results, in the cycle after header time
    output logic                      o_adm,
    output logic                      o_err_proto,
    output logic                      o_err_ipv4,
    output logic                      o_err_frag,
    output logic                      o_err_length,
    output arr_kind_e                 o_kind,
    output logic      [  NCELL_W-1:0] o_adm_cells,
    output logic      [    PAY_W-1:0] o_pay_bytes,
    output logic      [SESSION_W-1:0] o_adm_session,
    output logic      [    SEQ_W-1:0] o_adm_seq,
    output logic      [    SEQ_W-1:0] o_adm_seq_end,
    output logic      [MSG_CNT_W-1:0] o_adm_count
);

  localparam int BYTE_W = 8;
  localparam int WORD_W = 16;
  localparam int WIN_BYTES = 2 * BEAT_BYTES;
  localparam int ETH_TYPE_AT = 12;
  localparam int TAG_TYPE_AT = 16;
  localparam logic [WORD_W-1:0] TYPE_IPV4 = 16'h0800;
  localparam logic [WORD_W-1:0] TYPE_VLAN = 16'h8100;
  localparam logic [3:0] IP_VERSION = 4'd4;
  localparam logic [3:0] IHL_MIN = 4'd5;
  localparam logic [BYTE_W-1:0] PROTO_UDP = 8'd17;
  localparam int IP_FIXED = IPV4_MIN_HDR_BYTES;
  localparam int HDR_BEYOND = UDP_HDR_BYTES + MOLD_HDR_BYTES;

  // the UDP and MoldUDP64 headers start at U = 34 + 4u, u = IHL - 5 + tag
  localparam int NUM_UDP_AT = 12;
  localparam int UDP_AT_MIN = ETH_HDR_BYTES + IPV4_MIN_HDR_BYTES;
  localparam int FIELD_BYTES = UDP_HDR_BYTES + MOLD_HDR_BYTES;
  localparam int F_SRC_PORT = 0;
  localparam int F_DST_PORT = 2;
  localparam int F_UDP_LEN = 4;
  localparam int F_SESSION = UDP_HDR_BYTES;
  localparam int F_SEQ = F_SESSION + SESSION_W / BYTE_W;
  localparam int F_COUNT = F_SEQ + SEQ_W / BYTE_W;
  // the select is kept in several copies, each driving a few bytes, to keep its fan-out low
  localparam int SEL_BYTES = 4;
  localparam int SEL_COPIES = (FIELD_BYTES + SEL_BYTES - 1) / SEL_BYTES;

  // checksum words from byte 14 to byte 77, four bytes a group
  localparam int CK_FIRST = ETH_HDR_BYTES;
  localparam int CK_WORDS = 32;
  localparam int CK_GROUPS = CK_WORDS / 2;
  localparam int CK_LEVELS = 8;

  localparam int LEN_W = IP_LEN_W + 1;
  localparam logic [IP_LEN_W-1:0] TOTAL_MAX = IP_LEN_W'(IPV4_MAX_TOTAL);
  localparam int P0_W = BEAT_OFFS_W + 1;

  function automatic logic [BYTE_W-1:0] beat_byte(input logic [DATA_W-1:0] beat, input int at);
    return beat[BYTE_W*at+:BYTE_W];
  endfunction

  // rows left after l levels of 3:2 compression
  function automatic int ck_rows(input int levels);
    int rows;
    rows = CK_WORDS;
    for (int l = 0; l < levels; l++) begin
      rows = (rows / 3) * 2 + (rows % 3);
    end
    return rows;
  endfunction

  function automatic logic [WORD_W-1:0] carry_rotate(
      input logic [WORD_W-1:0] a, input logic [WORD_W-1:0] b, input logic [WORD_W-1:0] c);
    logic [WORD_W-1:0] carry;
    carry = (a & b) | (a & c) | (b & c);
    return {carry[WORD_W-2:0], carry[WORD_W-1]};
  endfunction

  if (ck_rows(CK_LEVELS) != 2) begin : g_ck_check
    $error("bnt_feed_rx_parse: the checksum tree does not end in two rows");
  end

  // beat 0 decode
  logic      [     WORD_W-1:0] eth_type;
  logic      [     WORD_W-1:0] tag_type;
  logic                        vlan;
  logic                        etype_ok;
  logic      [     BYTE_W-1:0] ip_byte         [   IP_FIXED];
  logic      [            3:0] ihl;
  logic                        ihl_ok;
  logic      [   IP_LEN_W-1:0] total;
  logic      [            5:0] ip_hdr_bytes;
  logic      [      LEN_W-1:0] pay_diff;
  logic                        pay_neg;
  logic                        len_bad;
  logic      [       P0_W-1:0] p0;
  logic      [      LEN_W-1:0] need;
  logic      [    NCELL_W-1:0] cells;
  logic      [ NUM_UDP_AT-1:0] udp_sel;
  logic      [  CK_GROUPS-1:0] ck_group;

  // beat 0 registers
  logic                        b0_etype_ok_r;
  logic                        b0_ver_ok_r;
  logic                        b0_ihl_ok_r;
  logic                        b0_proto_ok_r;
  logic                        b0_frag_r;
  logic                        b0_len_bad_r;
  logic      [       IP_W-1:0] b0_src_ip_r;
  logic      [       IP_W-1:0] b0_dst_ip_r;
  logic      [   IP_LEN_W-1:0] b0_udp_want_r;
  logic      [      PAY_W-1:0] b0_pay_r;
  logic      [    NCELL_W-1:0] b0_cells_r;
  logic                        b0_pay_beat_r;
  logic      [BEAT_OFFS_W-1:0] b0_pay_byte_r;
  logic      [ BEAT_IDX_W-1:0] b0_need_beat_r;
  logic      [BEAT_OFFS_W-1:0] b0_need_byte_r;
  logic      [ NUM_UDP_AT-1:0] b0_udp_sel_r    [ SEL_COPIES];
  logic      [  CK_GROUPS-1:0] b0_ck_group_r;

  // header window and fields
  logic      [     BYTE_W-1:0] win             [  WIN_BYTES];
  logic      [     BYTE_W-1:0] field           [FIELD_BYTES];
  logic      [   IP_LEN_W-1:0] udp_len;
  logic      [     WORD_W-1:0] ck_word         [   CK_WORDS];
  logic      [     WORD_W-1:0] ck_tree         [CK_LEVELS+1] [CK_WORDS];
  arr_kind_e                   kind;
  logic      [    MSG_CNT_W:0] seq_low;

  // header registers
  logic                        hs_valid_r;
  logic                        hs_err_proto_r;
  logic                        hs_err_ipv4_r;
  logic                        hs_err_frag_r;
  logic                        hs_err_length_r;
  arr_kind_e                   hs_kind_r;
  logic      [    NCELL_W-1:0] hs_cells_r;
  logic      [      PAY_W-1:0] hs_pay_r;
  logic      [  SESSION_W-1:0] hs_session_r;
  logic      [      SEQ_W-1:0] hs_seq_r;
  logic      [  MSG_CNT_W-1:0] hs_count_r;
  logic      [    MSG_CNT_W:0] hs_seq_low_r;
  logic      [     WORD_W-1:0] hs_ck_a_r;
  logic      [     WORD_W-1:0] hs_ck_b_r;
  logic                        ck_ok;

  // ethernet and ipv4 fixed header
  assign eth_type = {beat_byte(i_data, ETH_TYPE_AT), beat_byte(i_data, ETH_TYPE_AT + 1)};
  assign tag_type = {beat_byte(i_data, TAG_TYPE_AT), beat_byte(i_data, TAG_TYPE_AT + 1)};
  assign vlan = eth_type == TYPE_VLAN;

  always_comb begin
    for (int i = 0; i < IP_FIXED; i++) begin
      ip_byte[i] = vlan ? beat_byte(i_data, ETH_HDR_BYTES + VLAN_BYTES + i) :
          beat_byte(i_data, ETH_HDR_BYTES + i);
    end
  end

  assign etype_ok = (vlan ? tag_type : eth_type) == TYPE_IPV4;
  assign ihl = ip_byte[0][3:0];
  assign ihl_ok = ihl >= IHL_MIN;
  assign total = {ip_byte[2], ip_byte[3]};
  assign ip_hdr_bytes = {ihl, 2'b00};

  // lengths
  assign pay_diff = {1'b0, total} - LEN_W'(ip_hdr_bytes) - LEN_W'(HDR_BEYOND);
  assign pay_neg = pay_diff[LEN_W-1];
  assign len_bad = pay_neg || (total > TOTAL_MAX);
  assign cells = (len_bad || !ihl_ok) ? '0 :
      NCELL_W'(pay_diff[PAY_W-1:BEAT_OFFS_W]) + NCELL_W'(|pay_diff[BEAT_OFFS_W-1:0]);
  assign p0 = (vlan ? P0_W'(ETH_HDR_BYTES + VLAN_BYTES) : P0_W'(ETH_HDR_BYTES)) +
      P0_W'(ip_hdr_bytes) + P0_W'(HDR_BEYOND);
  assign need = (vlan ? LEN_W'(ETH_HDR_BYTES + VLAN_BYTES - 1) : LEN_W'(ETH_HDR_BYTES - 1)) +
      LEN_W'(total);

  // UDP header position and checksum groups
  always_comb begin
    udp_sel = '0;
    for (int u = 0; u < NUM_UDP_AT; u++) begin
      if (ihl_ok && (4'(u) == ihl - IHL_MIN + 4'(vlan))) begin
        udp_sel[u] = 1'b1;
      end
    end
    for (int g = 0; g < CK_GROUPS; g++) begin
      ck_group[g] = (5'(g) >= 5'(vlan)) && (5'(g) < 5'(ihl) + 5'(vlan));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      b0_etype_ok_r <= etype_ok;
      b0_ver_ok_r <= ip_byte[0][7:4] == IP_VERSION;
      b0_ihl_ok_r <= ihl_ok;
      b0_proto_ok_r <= ip_byte[9] == PROTO_UDP;
      b0_frag_r <= ip_byte[6][5] || ({ip_byte[6][4:0], ip_byte[7]} != '0);
      b0_len_bad_r <= len_bad;
      b0_src_ip_r <= {ip_byte[12], ip_byte[13], ip_byte[14], ip_byte[15]};
      b0_dst_ip_r <= {ip_byte[16], ip_byte[17], ip_byte[18], ip_byte[19]};
      b0_udp_want_r <= total - IP_LEN_W'(ip_hdr_bytes);
      b0_pay_r <= pay_diff[PAY_W-1:0];
      b0_cells_r <= cells;
      b0_pay_beat_r <= p0[P0_W-1];
      b0_pay_byte_r <= p0[BEAT_OFFS_W-1:0];
      b0_need_beat_r <= (need[LEN_W-1:BEAT_OFFS_W] > (LEN_W - BEAT_OFFS_W)'({BEAT_IDX_W{1'b1}})) ?
          '1 : BEAT_IDX_W'(need[LEN_W-1:BEAT_OFFS_W]);
      b0_need_byte_r <= need[BEAT_OFFS_W-1:0];
      for (int k = 0; k < SEL_COPIES; k++) begin
        b0_udp_sel_r[k] <= udp_sel;
      end
      b0_ck_group_r <= ck_group;
    end
  end

  assign o_pay_beat  = b0_pay_beat_r;
  assign o_pay_byte  = b0_pay_byte_r;
  assign o_cells     = b0_cells_r;
  assign o_need_beat = b0_need_beat_r;
  assign o_need_byte = b0_need_byte_r;

  // beat 0 and beat 1; a one-beat frame reads zeros past its beat
  always_comb begin
    for (int i = 0; i < BEAT_BYTES; i++) begin
      win[i] = beat_byte(i_prev, i);
      win[BEAT_BYTES+i] = i_hdr_single ? '0 : beat_byte(i_data, i);
    end
  end

  // UDP and MoldUDP64 headers
  always_comb begin
    for (int j = 0; j < FIELD_BYTES; j++) begin
      field[j] = '0;
      for (int u = 0; u < NUM_UDP_AT; u++) begin
        field[j] = field[j] | (win[UDP_AT_MIN+4*u+j] & {BYTE_W{b0_udp_sel_r[j/SEL_BYTES][u]}});
      end
    end
  end

  assign o_src_ip = b0_src_ip_r;
  assign o_dst_ip = b0_dst_ip_r;
  assign o_src_port = {field[F_SRC_PORT], field[F_SRC_PORT+1]};
  assign o_dst_port = {field[F_DST_PORT], field[F_DST_PORT+1]};
  assign udp_len = {field[F_UDP_LEN], field[F_UDP_LEN+1]};
  always_comb begin
    for (int i = 0; i < SESSION_W / BYTE_W; i++) begin
      o_session[SESSION_W-BYTE_W*(i+1)+:BYTE_W] = field[F_SESSION+i];
    end
    for (int i = 0; i < SEQ_W / BYTE_W; i++) begin
      o_seq[SEQ_W-BYTE_W*(i+1)+:BYTE_W] = field[F_SEQ+i];
    end
  end
  assign o_count = {field[F_COUNT], field[F_COUNT+1]};

  always_comb begin
    if (o_count == COUNT_HEARTBEAT) begin
      kind = ARR_HEARTBEAT;
    end else if (o_count == COUNT_END) begin
      kind = ARR_END;
    end else begin
      kind = ARR_DATA;
    end
  end

  assign seq_low = {1'b0, o_seq[MSG_CNT_W-1:0]} + {1'b0, o_count};

  // header checksum, reduced to two rows in ones' complement
  always_comb begin
    for (int w = 0; w < CK_WORDS; w++) begin
      ck_word[w] = {win[CK_FIRST+2*w], win[CK_FIRST+2*w+1]} & {WORD_W{b0_ck_group_r[w/2]}};
    end
  end

  always_comb begin
    ck_tree[0] = ck_word;
    for (int l = 0; l < CK_LEVELS; l++) begin
      for (int r = 0; r < CK_WORDS; r++) begin
        ck_tree[l+1][r] = '0;
      end
      for (int t = 0; t < CK_WORDS / 3; t++) begin
        if (t < ck_rows(l) / 3) begin
          ck_tree[l+1][2*t] = ck_tree[l][3*t] ^ ck_tree[l][3*t+1] ^ ck_tree[l][3*t+2];
          // the carry out of bit 15 comes back in at bit 0
          ck_tree[l+1][2*t+1] = carry_rotate(ck_tree[l][3*t], ck_tree[l][3*t+1], ck_tree[l][3*t+2]);
        end
      end
      for (int t = 0; t < 2; t++) begin
        if (t < ck_rows(l) % 3) begin
          ck_tree[l+1][2*(ck_rows(l)/3)+t] = ck_tree[l][3*(ck_rows(l)/3)+t];
        end
      end
    end
  end

  // header results
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hs_valid_r <= 1'b0;
    end else begin
      hs_valid_r <= i_hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hdr) begin
      hs_err_proto_r <= !b0_etype_ok_r || !b0_proto_ok_r;
      hs_err_ipv4_r <= !b0_ver_ok_r || !b0_ihl_ok_r;
      hs_err_frag_r <= b0_frag_r;
      hs_err_length_r <= b0_len_bad_r || (udp_len != b0_udp_want_r);
      hs_kind_r <= kind;
      hs_cells_r <= (kind == ARR_DATA) ? b0_cells_r : '0;
      hs_pay_r <= b0_pay_r;
      hs_session_r <= o_session;
      hs_seq_r <= o_seq;
      hs_count_r <= o_count;
      hs_seq_low_r <= seq_low;
      hs_ck_a_r <= ck_tree[CK_LEVELS][0];
      hs_ck_b_r <= ck_tree[CK_LEVELS][1];
    end
  end

  // the two rows sum to 0 mod 0xffff when the words do; both rows are 0 only for all-zero words
  assign ck_ok = ((hs_ck_a_r ^ hs_ck_b_r) == '1) || ((hs_ck_a_r & hs_ck_b_r) == '1);

  assign o_adm = hs_valid_r;
  assign o_err_proto = hs_err_proto_r;
  assign o_err_ipv4 = hs_err_ipv4_r || !ck_ok;
  assign o_err_frag = hs_err_frag_r;
  assign o_err_length = hs_err_length_r;
  assign o_kind = hs_kind_r;
  assign o_adm_cells = hs_cells_r;
  assign o_pay_bytes = hs_pay_r;
  assign o_adm_session = hs_session_r;
  assign o_adm_seq = hs_seq_r;
  assign o_adm_count = hs_count_r;

  // N = S + count in two steps, and N = S for heartbeats and end packets
  assign o_adm_seq_end = (hs_count_r == COUNT_END) ? hs_seq_r : {
    hs_seq_r[SEQ_W-1:MSG_CNT_W] + (SEQ_W - MSG_CNT_W)'(hs_seq_low_r[MSG_CNT_W]),
    hs_seq_low_r[MSG_CNT_W-1:0]
  };

  // the payload starts two bytes into a four-byte step
  a_pay_byte :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hdr && b0_ihl_ok_r && b0_cells_r != '0 |-> b0_pay_byte_r[1:0] == 2'd2);
  a_udp_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr |-> $onehot0(b0_udp_sel_r[0]));
  a_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hdr |-> b0_cells_r <= NCELL_W'(MAX_CELLS));

endmodule
