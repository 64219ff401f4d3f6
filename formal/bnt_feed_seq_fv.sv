module bnt_feed_seq_fv
  import bnt_feed_pkg::*;
  import bnt_feed_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input global_cfg_t i_global,
    input ch_cfg_t     i_ch_cfg    [  NUM_CH],
    input logic        i_arr_valid [NUM_LINE],
    input arrival_t    i_arr       [NUM_LINE],
    input logic        i_free_ready[NUM_LINE],
    input logic        i_rec_ready,
    input logic        i_req_ready
);

  logic                         o_arr_ready[NUM_LINE];
  ch_view_t                     o_ch_view  [  NUM_CH];
  ch_status_t                   o_ch_status[  NUM_CH];
  logic                         o_free_valid[NUM_LINE];
  free_t                        o_free     [NUM_LINE];
  logic                         o_rec_valid;
  record_t                      o_rec;
  logic                         o_req_valid;
  retx_req_t                    o_req;
  logic        [  LINE_CNT-1:0] o_cnt_ev   [NUM_LINE];
  logic        [GLOBAL_CNT-1:0] o_gcnt_ev;
  logic                         o_drained;
  logic        [HOLD_CNT_W-1:0] o_hold_free[NUM_LINE];

  // reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  // the proof starts from this initial value, which marks its first cycle
  logic                         init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  bnt_fv_assume u_as_init_reset (.i_ok(!init_r || !i_rst_n));

  bnt_feed_seq u_seq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_global    (i_global),
      .i_ch_cfg    (i_ch_cfg),
      .i_arr_valid (i_arr_valid),
      .o_arr_ready (o_arr_ready),
      .i_arr       (i_arr),
      .o_ch_view   (o_ch_view),
      .o_ch_status (o_ch_status),
      .o_free_valid(o_free_valid),
      .i_free_ready(i_free_ready),
      .o_free      (o_free),
      .o_rec_valid (o_rec_valid),
      .i_rec_ready (i_rec_ready),
      .o_rec       (o_rec),
      .o_req_valid (o_req_valid),
      .i_req_ready (i_req_ready),
      .o_req       (o_req),
      .o_cnt_ev    (o_cnt_ev),
      .o_gcnt_ev   (o_gcnt_ev),
      .o_drained   (o_drained),
      .o_hold_free (o_hold_free)
  );

  bnt_feed_seq_props #(
      .BOUND_W(12)
  ) u_props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_global       (i_global),
      .i_ch_cfg       (i_ch_cfg),
      .i_arr_valid    (i_arr_valid),
      .o_arr_ready    (o_arr_ready),
      .i_arr          (i_arr),
      .o_ch_status    (o_ch_status),
      .i_free_ready   (i_free_ready),
      .out_rec_valid_r(u_seq.out_rec_valid_r),
      .rec_push       (u_seq.rec_push),
      .i_rec_ready    (i_rec_ready),
      .i_req_ready    (i_req_ready)
  );

  // reachability
  for (genvar c = 0; c < NUM_CH; c++) begin : g_cover
    bnt_fv_cover u_c_gap (
        .i_ok(i_rst_n && u_props.push_here[c] && u_props.synced_r[c] &&
            (u_props.rec_push.rtype == REC_GAP))
    );
    bnt_fv_cover u_c_skip (
        .i_ok(i_rst_n && u_props.push_here[c] && u_props.synced_r[c] &&
            (u_props.rec_push.rtype == REC_DATA) && (u_props.rec_push.skip != '0))
    );
    bnt_fv_cover u_c_reexam (
        .i_ok(i_rst_n && u_seq.dec_valid_r && (u_seq.dec_ch_r == CH_W'(c)) &&
            (u_seq.dec_src_r == EV_SERVICE) && u_seq.rec_valid)
    );
  end

endmodule
