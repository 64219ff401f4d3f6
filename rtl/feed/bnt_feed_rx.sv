module bnt_feed_rx
  import bnt_feed_pkg::*;
#(
    parameter int LINE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // line, no ready
    input logic              i_rx_tvalid,
    input logic [DATA_W-1:0] i_rx_tdata,
    input logic [KEEP_W-1:0] i_rx_tkeep,
    input logic              i_rx_tlast,
    input logic              i_rx_tuser,

    // settings and channel state
    input global_cfg_t i_global,
    input ch_cfg_t     i_ch_cfg [NUM_CH],
    input ch_view_t    i_ch_view[NUM_CH],

    // admission
    output logic                 o_rsv_valid,
    output logic                 o_rsv_sub,
    output logic [SUB_RSV_W-1:0] o_rsv_first,
    output logic [SUB_RSV_W-1:0] o_rsv_second,
    input  logic [SUB_CNT_W-1:0] i_avail     [NUM_SUB],

    // returns
    output logic                 o_ret_valid,
    output logic [SUB_RSV_W-1:0] o_ret_cells[NUM_SUB],

    // cell writes
    output logic              o_wr_valid,
    output logic              o_wr_sub,
    output logic              o_wr_first,
    output logic [DATA_W-1:0] o_wr_data,
    input  logic [CELL_W-1:0] i_wr_cell,

    // arrivals
    output logic     o_arr_valid,
    input  logic     i_arr_ready,
    output arrival_t o_arr,

    // counter events
    output logic [LINE_CNT-1:0] o_cnt_ev
);

  localparam int BYTE_W = 8;
  localparam int BEAT_IDX_W = 6;
  localparam int ARR_W = $bits(arrival_t);
  localparam int ARR_CNT_W = $clog2(ARR_DEPTH + 1);
  localparam logic [BEAT_IDX_W-1:0] BEAT_IDX_MAX = '1;

  if (LINE >= NUM_LINE) begin : g_line_check
    $error("bnt_feed_rx: LINE must be below NUM_LINE");
  end

  // cells alternate between two sub-banks, named by one bit
  if (NUM_SUB != 2) begin : g_sub_check
    $error("bnt_feed_rx: two sub-banks expected");
  end

  // input register
  logic                        in_valid_r;
  logic      [     DATA_W-1:0] in_data_r;
  logic      [     KEEP_W-1:0] in_keep_r;
  logic                        in_last_r;
  logic                        in_user_r;
  logic      [     DATA_W-1:0] keep_mask;

  // framing
  logic                        sync_r;
  logic                        beat;
  logic                        discard;
  logic      [ BEAT_IDX_W-1:0] beat_idx_r;
  logic      [     DATA_W-1:0] prev_r;
  logic                        start;
  logic                        hdr;
  logic                        hdr_second;
  logic                        resync;

  // frame end, a cycle after the last beat
  logic                        end_r;
  logic                        single_r;
  logic      [ BEAT_IDX_W-1:0] end_idx_r;
  logic      [     KEEP_W-1:0] end_keep_r;
  logic                        end_user_r;
  logic                        end_short;

  // parse
  logic                        pay_beat;
  logic      [BEAT_OFFS_W-1:0] pay_byte;
  logic      [    NCELL_W-1:0] shape_cells;
  logic      [ BEAT_IDX_W-1:0] need_beat;
  logic      [BEAT_OFFS_W-1:0] need_byte;
  logic      [       IP_W-1:0] hdr_src_ip;
  logic      [       IP_W-1:0] hdr_dst_ip;
  logic      [     PORT_W-1:0] hdr_src_port;
  logic      [     PORT_W-1:0] hdr_dst_port;
  logic      [  SESSION_W-1:0] hdr_session;
  logic      [      SEQ_W-1:0] hdr_seq;
  logic      [  MSG_CNT_W-1:0] hdr_count;
  logic                        adm;
  logic                        err_proto;
  logic                        err_ipv4;
  logic                        err_frag;
  logic                        err_length;
  arr_kind_e                   adm_kind;
  logic      [    NCELL_W-1:0] adm_cells;
  logic      [      PAY_W-1:0] adm_pay_bytes;
  logic      [  SESSION_W-1:0] adm_session;
  logic      [      SEQ_W-1:0] adm_seq;
  logic      [      SEQ_W-1:0] adm_seq_end;
  logic      [  MSG_CNT_W-1:0] adm_count;

  // admission decision of the frame in progress
  logic                        ctx_admit;
  logic                        ctx_write;
  logic                        ctx_sub;
  logic      [    NCELL_W-1:0] ctx_cells;
  logic                        ctx_fail;
  line_cnt_e                   ctx_class;
  logic                        ctx_retx;
  arrival_t                    ctx_arr;

  // frame done
  logic                        done;
  logic                        done_user;
  logic                        done_short;
  logic      [    NCELL_W-1:0] done_cells;
  logic      [     CELL_W-1:0] done_first_cell;
  logic                        hdr_class;
  logic                        reached_match;
  line_cnt_e                   out_class;
  logic                        out_fail;
  logic                        drop;
  logic                        push;
  logic                        release_slot;
  logic      [    NCELL_W-1:0] ret_first;
  logic      [    NCELL_W-1:0] ret_second;
  arrival_t                    arr;
  logic                        arr_push;
  logic                        arr_in_ready;
  logic                        arr_queued;
  logic      [      ARR_W-1:0] arr_out;
  logic                        pop;
  logic      [  ARR_CNT_W-1:0] unused_arr_count;
  logic                        unused_arr_full;
  logic                        unused_arr_empty;
  logic      [   LINE_CNT-1:0] cnt_ev_r;
  logic      [   LINE_CNT-1:0] cnt_ev_nxt;

  // input register; bytes past tkeep read as zero
  always_comb begin
    for (int i = 0; i < KEEP_W; i++) begin
      keep_mask[BYTE_W*i+:BYTE_W] = {BYTE_W{i_rx_tkeep[i]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_rx_tvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rx_tvalid) begin
      in_data_r <= i_rx_tdata & keep_mask;
      in_keep_r <= i_rx_tkeep;
      in_last_r <= i_rx_tlast;
      in_user_r <= i_rx_tuser;
    end
  end

  // after reset every beat up to the first tlast is dropped, since a frame cannot be parsed from
  // its middle
  assign beat = in_valid_r && sync_r;
  assign discard = in_valid_r && !sync_r;
  assign resync = discard && in_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r <= 1'b0;
      beat_idx_r <= '0;
      end_r <= 1'b0;
      single_r <= 1'b0;
    end else begin
      if (resync) begin
        sync_r <= 1'b1;
      end
      if (beat) begin
        if (in_last_r) begin
          beat_idx_r <= '0;
        end else if (beat_idx_r != BEAT_IDX_MAX) begin
          beat_idx_r <= beat_idx_r + 1'b1;
        end
      end
      end_r <= beat && in_last_r;
      single_r <= beat && in_last_r && (beat_idx_r == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      prev_r <= in_data_r;
    end
    if (beat && in_last_r) begin
      end_idx_r  <= beat_idx_r;
      end_keep_r <= in_keep_r;
      end_user_r <= in_user_r;
    end
  end

  assign start = beat && (beat_idx_r == '0);

  // header time: beat 1 in the input register, or the cycle after a one-beat frame
  assign hdr_second = beat && (beat_idx_r == BEAT_IDX_W'(1));
  assign hdr = hdr_second || single_r;

  // shorter than H + T
  assign end_short = (end_idx_r < need_beat) || ((end_idx_r == need_beat) && !end_keep_r[need_byte]);

  bnt_feed_rx_parse #(
      .BEAT_IDX_W(BEAT_IDX_W)
  ) u_parse (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (start),
      .i_data       (in_data_r),
      .i_prev       (prev_r),
      .i_hdr        (hdr),
      .i_hdr_single (single_r),
      .o_pay_beat   (pay_beat),
      .o_pay_byte   (pay_byte),
      .o_cells      (shape_cells),
      .o_need_beat  (need_beat),
      .o_need_byte  (need_byte),
      .o_src_ip     (hdr_src_ip),
      .o_dst_ip     (hdr_dst_ip),
      .o_src_port   (hdr_src_port),
      .o_dst_port   (hdr_dst_port),
      .o_session    (hdr_session),
      .o_seq        (hdr_seq),
      .o_count      (hdr_count),
      .o_adm        (adm),
      .o_err_proto  (err_proto),
      .o_err_ipv4   (err_ipv4),
      .o_err_frag   (err_frag),
      .o_err_length (err_length),
      .o_kind       (adm_kind),
      .o_adm_cells  (adm_cells),
      .o_pay_bytes  (adm_pay_bytes),
      .o_adm_session(adm_session),
      .o_adm_seq    (adm_seq),
      .o_adm_seq_end(adm_seq_end),
      .o_adm_count  (adm_count)
  );

  bnt_feed_rx_admit u_admit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_global      (i_global),
      .i_ch_cfg      (i_ch_cfg),
      .i_ch_view     (i_ch_view),
      .i_src_ip      (hdr_src_ip),
      .i_dst_ip      (hdr_dst_ip),
      .i_src_port    (hdr_src_port),
      .i_dst_port    (hdr_dst_port),
      .i_session     (hdr_session),
      .i_seq         (hdr_seq),
      .i_count       (hdr_count),
      .i_adm         (adm),
      .i_err_proto   (err_proto),
      .i_err_ipv4    (err_ipv4),
      .i_err_frag    (err_frag),
      .i_err_length  (err_length),
      .i_kind        (adm_kind),
      .i_cells       (adm_cells),
      .i_pay_bytes   (adm_pay_bytes),
      .i_adm_session (adm_session),
      .i_adm_seq     (adm_seq),
      .i_adm_seq_end (adm_seq_end),
      .i_adm_count   (adm_count),
      .o_rsv_valid   (o_rsv_valid),
      .o_rsv_sub     (o_rsv_sub),
      .o_rsv_first   (o_rsv_first),
      .o_rsv_second  (o_rsv_second),
      .i_avail       (i_avail),
      .i_slot_pop    (pop),
      .i_slot_release(release_slot),
      .o_ctx_admit   (ctx_admit),
      .o_ctx_write   (ctx_write),
      .o_ctx_sub     (ctx_sub),
      .o_ctx_cells   (ctx_cells),
      .o_ctx_fail    (ctx_fail),
      .o_ctx_class   (ctx_class),
      .o_ctx_retx    (ctx_retx),
      .o_ctx_arr     (ctx_arr)
  );

  bnt_feed_rx_align #(
      .BEAT_IDX_W(BEAT_IDX_W)
  ) u_align (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_beat           (beat),
      .i_beat_idx       (beat_idx_r),
      .i_beat_last      (in_last_r),
      .i_data           (in_data_r),
      .i_prev           (prev_r),
      .i_end            (end_r),
      .i_end_idx        (end_idx_r),
      .i_end_user       (end_user_r),
      .i_end_short      (end_short),
      .i_pay_beat       (pay_beat),
      .i_pay_byte       (pay_byte),
      .i_cells          (shape_cells),
      .i_write          (ctx_write),
      .i_start_sub      (ctx_sub),
      .o_wr_valid       (o_wr_valid),
      .o_wr_sub         (o_wr_sub),
      .o_wr_first       (o_wr_first),
      .o_wr_data        (o_wr_data),
      .i_wr_cell        (i_wr_cell),
      .o_done           (done),
      .o_done_user      (done_user),
      .o_done_short     (done_short),
      .o_done_cells     (done_cells),
      .o_done_first_cell(done_first_cell)
  );

  // outcome: tuser, then the header's own errors, then a short frame, then the rest
  assign hdr_class = ctx_fail && (ctx_class inside {CNT_ERR_PROTO, CNT_ERR_IPV4, CNT_ERR_FRAG,
                                                    CNT_ERR_LENGTH});
  always_comb begin
    out_fail = 1'b1;
    if (done_user) begin
      out_class = CNT_ERR_TUSER;
    end else if (hdr_class) begin
      out_class = ctx_class;
    end else if (done_short) begin
      out_class = CNT_ERR_LENGTH;
    end else begin
      out_class = ctx_class;
      out_fail  = ctx_fail;
    end
  end
  assign reached_match = !done_user && !hdr_class && !done_short;

  // arrival, once the last cell write is out; a bad frame with no cell has nothing to free
  assign drop = done_user || done_short;
  assign push = done && ctx_admit && !(drop && (done_cells == '0));
  assign release_slot = done && ctx_admit && drop && (done_cells == '0);

  always_comb begin
    arr = ctx_arr;
    if (drop) begin
      arr.kind = ARR_DROP;
    end
    arr.first_cell = done_first_cell;
    arr.cells = done_cells;
  end

  // An arrival pushed into an empty FIFO is offered in the same cycle and is queued only if it
  // is not taken. The sequencer can then see it with the frame's last cell write, which is safe
  // because the buffer holds a read of a sub-bank back while a write to it is queued.
  assign arr_push = push && (arr_queued || !i_arr_ready);

  bnt_fifo #(
      .WIDTH          (ARR_W),
      .DEPTH          (ARR_DEPTH),
      .CHECK_IN_STABLE(1'b0)
  ) u_arr_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (arr_push),
      .o_in_ready (arr_in_ready),
      .i_in_data  (arr),
      .o_out_valid(arr_queued),
      .i_out_ready(i_arr_ready),
      .o_out_data (arr_out),
      .o_count    (unused_arr_count),
      .o_full     (unused_arr_full),
      .o_empty    (unused_arr_empty)
  );

  assign o_arr_valid = arr_queued || push;
  assign o_arr = arr_queued ? arrival_t'(arr_out) : arr;
  assign pop = o_arr_valid && i_arr_ready;

  // unused reservation back at the frame's end
  assign ret_first = ((ctx_cells + 1'b1) >> 1) - ((done_cells + 1'b1) >> 1);
  assign ret_second = (ctx_cells >> 1) - (done_cells >> 1);
  assign o_ret_valid = done && ctx_admit && ((ret_first != '0) || (ret_second != '0));

  always_comb begin
    for (int s = 0; s < NUM_SUB; s++) begin
      o_ret_cells[s] = SUB_RSV_W'((s[0] == ctx_sub) ? ret_first : ret_second);
    end
  end

  // counter events
  always_comb begin
    cnt_ev_nxt = '0;
    cnt_ev_nxt[CNT_RESYNC] = resync;
    if (done) begin
      cnt_ev_nxt[CNT_FRAMES] = 1'b1;
      if (out_fail) begin
        cnt_ev_nxt[out_class] = 1'b1;
      end
      cnt_ev_nxt[CNT_RETX] = ctx_retx && reached_match;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_ev_r <= '0;
    end else begin
      cnt_ev_r <= cnt_ev_nxt;
    end
  end

  assign o_cnt_ev = cnt_ev_r;

  // arrivals are never refused, since a slot was reserved at admission
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> arr_in_ready);
  a_arr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arr_valid && !i_arr_ready |=> o_arr_valid && $stable(
      o_arr
  ));

  // writes only for admitted data frames, within their cells
  a_wr_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> ctx_admit && ctx_write);
  a_done_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done |-> done_cells <= ctx_cells);
  a_ret_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid |-> done && ctx_admit);

  // each frame counts FRAMES and at most one outcome; an admitted good frame counts none here
  a_one_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      o_cnt_ev & ~((LINE_CNT'(1) << CNT_FRAMES) | (LINE_CNT'(1) << CNT_RESYNC) |
                   (LINE_CNT'(1) << CNT_RETX))
  ) == int'(o_cnt_ev[CNT_FRAMES] && !$past(
      push && !drop
  )));
  a_class_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cnt_ev[CNT_RETX] |-> o_cnt_ev[CNT_FRAMES]);
  a_resync_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resync |-> !sync_r);

endmodule
