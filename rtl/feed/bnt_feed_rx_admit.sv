module bnt_feed_rx_admit
  import bnt_feed_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // settings and channel state
    input global_cfg_t i_global,
    input ch_cfg_t     i_ch_cfg [NUM_CH],
    input ch_view_t    i_ch_view[NUM_CH],

    // fields at header time
    input logic [     IP_W-1:0] i_src_ip,
    input logic [     IP_W-1:0] i_dst_ip,
    input logic [   PORT_W-1:0] i_src_port,
    input logic [   PORT_W-1:0] i_dst_port,
    input logic [SESSION_W-1:0] i_session,
    input logic [    SEQ_W-1:0] i_seq,
    input logic [MSG_CNT_W-1:0] i_count,

    // header results at admission time
    input logic                      i_adm,
    input logic                      i_err_proto,
    input logic                      i_err_ipv4,
    input logic                      i_err_frag,
    input logic                      i_err_length,
    input arr_kind_e                 i_kind,
    input logic      [  NCELL_W-1:0] i_cells,
    input logic      [    PAY_W-1:0] i_pay_bytes,
    input logic      [SESSION_W-1:0] i_adm_session,
    input logic      [    SEQ_W-1:0] i_adm_seq,
    input logic      [    SEQ_W-1:0] i_adm_seq_end,
    input logic      [MSG_CNT_W-1:0] i_adm_count,

    // reservation
    output logic                 o_rsv_valid,
    output logic                 o_rsv_sub,
    output logic [SUB_RSV_W-1:0] o_rsv_first,
    output logic [SUB_RSV_W-1:0] o_rsv_second,
    input  logic [SUB_CNT_W-1:0] i_avail     [NUM_SUB],

    // arrival slots
    input logic i_slot_pop,
    input logic i_slot_release,

    // decision of the last admitted or refused frame
    output logic                    o_ctx_admit,
    output logic                    o_ctx_write,
    output logic                    o_ctx_sub,
    output logic      [NCELL_W-1:0] o_ctx_cells,
    output logic                    o_ctx_fail,
    output line_cnt_e               o_ctx_class,
    output logic                    o_ctx_retx,
    output arrival_t                o_ctx_arr
);

  localparam int SLOT_W = $clog2(ARR_DEPTH + 1);
  localparam int HOST_W = IP_W + PORT_W;
  localparam int LE_BLOCK_W = 16;
  localparam int LE_BLOCKS = SEQ_W / LE_BLOCK_W;

  // channel match at header time
  logic        [   NUM_CH-1:0] feed;
  logic        [   NUM_CH-1:0] server;
  logic                        own;
  global_cfg_t                 unused_global;
  logic        [LE_BLOCKS-1:0] le_gen        [NUM_CH];
  logic        [LE_BLOCKS-1:0] le_prop       [NUM_CH];
  logic        [   NUM_CH-1:0] match_r;
  logic        [   NUM_CH-1:0] feed_r;
  logic        [   NUM_CH-1:0] session_r;
  logic        [   NUM_CH-1:0] dup_check_r;
  logic        [LE_BLOCKS-1:0] le_gen_r      [NUM_CH];
  logic        [LE_BLOCKS-1:0] le_prop_r     [NUM_CH];

  // admission
  logic        [   NUM_CH-1:0] expired;
  logic        [   NUM_CH-1:0] below;
  logic        [   NUM_CH-1:0] first;
  logic                        any;
  logic                        session_ok;
  logic                        dup;
  logic                        retx;
  logic        [     CH_W-1:0] ch;
  logic                        start;
  logic        [SUB_CNT_W-1:0] need_first;
  logic        [SUB_CNT_W-1:0] need_second;
  logic                        fits;
  logic                        slot_ok;
  logic                        fail;
  line_cnt_e                   fail_class;
  logic                        admit;
  logic        [   SLOT_W-1:0] slots_r;

  logic                        ctx_admit_r;
  logic                        ctx_write_r;
  logic                        ctx_sub_r;
  logic        [  NCELL_W-1:0] ctx_cells_r;
  logic                        ctx_fail_r;
  line_cnt_e                   ctx_class_r;
  logic                        ctx_retx_r;
  arrival_t                    ctx_arr_r;

  // S + count <= E exactly when S + count + ~E does not carry out of 64 bits. The carry is
  // split in 16-bit blocks at header time and joined at admission, since a 64-bit carry after
  // the field select does not fit one cycle.
  function automatic logic [2*LE_BLOCKS-1:0] seq_end_blocks(input logic [SEQ_W-1:0] seq,
                                                            input logic [MSG_CNT_W-1:0] count,
                                                            input logic [SEQ_W-1:0] expected);
    logic [SEQ_W-1:0] add;
    logic [SEQ_W-1:0] sum;
    logic [SEQ_W-1:0] carry;
    logic [SEQ_W-1:0] shifted;
    logic [LE_BLOCK_W:0] block;
    logic [LE_BLOCKS-1:0] gen;
    logic [LE_BLOCKS-1:0] prop;
    add = SEQ_W'(count);
    sum = seq ^ add ^ ~expected;
    carry = (seq & add) | (seq & ~expected) | (add & ~expected);
    shifted = {carry[SEQ_W-2:0], 1'b0};
    for (int b = 0; b < LE_BLOCKS; b++) begin
      block   = {1'b0, sum[LE_BLOCK_W*b+:LE_BLOCK_W]} + {1'b0, shifted[LE_BLOCK_W*b+:LE_BLOCK_W]};
      gen[b]  = block[LE_BLOCK_W];
      prop[b] = (sum[LE_BLOCK_W*b+:LE_BLOCK_W] ^ shifted[LE_BLOCK_W*b+:LE_BLOCK_W]) == '1;
    end
    gen[LE_BLOCKS-1] = gen[LE_BLOCKS-1] || carry[SEQ_W-1];
    return {prop, gen};
  endfunction

  function automatic logic block_carry(input logic [LE_BLOCKS-1:0] gen,
                                       input logic [LE_BLOCKS-1:0] prop);
    logic carry;
    carry = 1'b0;
    for (int b = 0; b < LE_BLOCKS; b++) begin
      carry = gen[b] || (prop[b] && carry);
    end
    return carry;
  endfunction

  // compares, registered before the pick
  assign unused_global = i_global;
  assign own = {i_dst_ip, i_dst_port} == {i_global.own_ip, i_global.own_port};

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      feed[c] = {i_dst_ip, i_dst_port} == HOST_W'({i_ch_cfg[c].group_ip, i_ch_cfg[c].group_port});
      server[c] = {i_src_ip, i_src_port} ==
          HOST_W'({i_ch_cfg[c].server_ip, i_ch_cfg[c].server_port});
      {le_prop[c], le_gen[c]} = seq_end_blocks(i_seq, i_count, i_ch_view[c].expected);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      match_r[c] <= i_ch_view[c].accept && (feed[c] || (own && server[c]));
      feed_r[c] <= feed[c];
      session_r[c] <= i_ch_view[c].learn_any || (i_session == i_ch_view[c].session);
      dup_check_r[c] <= i_ch_view[c].dup_check;
      le_gen_r[c] <= le_gen[c];
      le_prop_r[c] <= le_prop[c];
    end
  end

  // N <= E per channel, from the block carries
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      expired[c] = dup_check_r[c] && !block_carry(le_gen_r[c], le_prop_r[c]);
    end
  end

  // lowest matching channel
  assign below = NUM_CH'(bnt_pkg::vector_fill_up(bnt_pkg::VECTOR_W'(match_r), NUM_CH)) << 1;
  assign first = match_r & ~below;
  assign any = |match_r;
  assign session_ok = |(first & session_r);
  assign dup = (i_kind == ARR_DATA) && |(first & expired);
  assign retx = |(first & ~feed_r);
  assign ch = CH_W'(bnt_pkg::vector_encode(bnt_pkg::VECTOR_W'(first), NUM_CH));

  // cells: the start sub-bank is the one with more available
  assign start = i_avail[1] > i_avail[0];
  assign need_first = SUB_CNT_W'(i_cells[NCELL_W-1:1]) + SUB_CNT_W'(i_cells[0]);
  assign need_second = SUB_CNT_W'(i_cells[NCELL_W-1:1]);
  // either order fits exactly when the larger sub-bank first fits, which keeps the start
  // compare off the admission path
  assign fits = ((i_avail[0] >= need_first) && (i_avail[1] >= need_second)) ||
      ((i_avail[1] >= need_first) && (i_avail[0] >= need_second));
  assign slot_ok = slots_r != SLOT_W'(ARR_DEPTH);

  // outcome, first row that applies
  always_comb begin
    fail = 1'b1;
    fail_class = CNT_FRAMES;
    if (i_err_proto) begin
      fail_class = CNT_ERR_PROTO;
    end else if (i_err_ipv4) begin
      fail_class = CNT_ERR_IPV4;
    end else if (i_err_frag) begin
      fail_class = CNT_ERR_FRAG;
    end else if (i_err_length) begin
      fail_class = CNT_ERR_LENGTH;
    end else if (!any) begin
      fail_class = CNT_ERR_CHANNEL;
    end else if (!session_ok) begin
      fail_class = CNT_ERR_SESSION;
    end else if (dup) begin
      fail_class = CNT_DUPLICATE;
    end else if (!fits || !slot_ok) begin
      fail_class = CNT_OVF_CELLS;
    end else begin
      fail = 1'b0;
    end
  end

  assign admit = i_adm && !fail;

  assign o_rsv_valid = admit && (i_cells != '0);
  assign o_rsv_sub = start;
  assign o_rsv_first = SUB_RSV_W'(need_first);
  assign o_rsv_second = SUB_RSV_W'(need_second);

  // arrival slots, reserved at admission and freed by a pop or by a frame that pushes nothing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_r <= '0;
    end else begin
      slots_r <= slots_r + SLOT_W'(admit) - SLOT_W'(i_slot_pop) - SLOT_W'(i_slot_release);
    end
  end

  // decision, kept until the frame's end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_admit_r <= 1'b0;
      ctx_write_r <= 1'b0;
    end else if (i_adm) begin
      ctx_admit_r <= admit;
      ctx_write_r <= admit && (i_kind == ARR_DATA);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adm) begin
      ctx_sub_r <= start;
      ctx_cells_r <= i_cells;
      ctx_fail_r <= fail;
      ctx_class_r <= fail_class;
      ctx_retx_r <= any && retx;
      ctx_arr_r.kind <= i_kind;
      ctx_arr_r.retx <= retx;
      ctx_arr_r.ch <= ch;
      ctx_arr_r.session <= i_adm_session;
      ctx_arr_r.seq <= i_adm_seq;
      ctx_arr_r.seq_end <= i_adm_seq_end;
      ctx_arr_r.count <= i_adm_count;
      ctx_arr_r.pay_bytes <= i_pay_bytes;
      ctx_arr_r.first_cell <= '0;
      ctx_arr_r.cells <= '0;
    end
  end

  assign o_ctx_admit = ctx_admit_r;
  assign o_ctx_write = ctx_write_r;
  assign o_ctx_sub   = ctx_sub_r;
  assign o_ctx_cells = ctx_cells_r;
  assign o_ctx_fail  = ctx_fail_r;
  assign o_ctx_class = ctx_class_r;
  assign o_ctx_retx  = ctx_retx_r;
  assign o_ctx_arr   = ctx_arr_r;

  // reservation within the available cells
  a_rsv_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsv_valid |-> SUB_CNT_W'(o_rsv_first) <= i_avail[o_rsv_sub] &&
        SUB_CNT_W'(o_rsv_second) <= i_avail[!o_rsv_sub]);
  a_rsv_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsv_valid |-> o_rsv_first == o_rsv_second || o_rsv_first == o_rsv_second + 1'b1);

  // arrival slots
  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_r <= SLOT_W'(ARR_DEPTH));
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_pop || i_slot_release |-> slots_r != '0);

  // one decision a cycle, on a picked channel
  a_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm |-> $onehot0(
      first
  ) && (any == |first));
  a_admit_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_adm |-> fail == (fail_class != CNT_FRAMES));

endmodule
