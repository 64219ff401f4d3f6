module bnt_snp_fv
  import bnt_pkg::*;
#(
    parameter  int NTRK  = 4,
    localparam int TW    = $clog2(NTRK),
    localparam int BIT_W = $clog2(DATA_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_hp_snp_valid,
    input logic [SNP_TAG_W-1:0] i_hp_snp_tag,
    input logic [  LADDR_W-1:0] i_hp_snp_addr,
    input logic                 i_hp_sr_ready,
    input logic [     NTRK-1:0] i_scam_match,
    input trk_t                 i_trk         [NTRK],
    input logic                 i_starve_commit,
    input logic [       TW-1:0] i_starve_idx,
    input logic [   DATA_W-1:0] i_buf_rdata,
    input logic                 i_buf_rpoison,
    input logic [    BIT_W-1:0] i_data_bit
);

  logic                   o_hp_snp_ready;
  logic                   o_hp_sr_valid;
  sr_op_e                 o_hp_sr_op;
  logic   [SNP_TAG_W-1:0] o_hp_sr_tag;
  logic                   o_hp_sr_poison;
  logic   [   DATA_W-1:0] o_hp_sr_data;
  logic                   o_scam_valid;
  logic   [  LADDR_W-1:0] o_scam_laddr;
  logic   [     NTRK-1:0] o_snp_blk;
  logic                   o_loss_valid;
  logic   [       TW-1:0] o_loss_idx;
  logic                   o_rereq_valid;
  logic   [       TW-1:0] o_rereq_idx;
  logic                   o_sbuf_req;
  logic   [   SLOT_W-1:0] o_sbuf_slot;
  logic                   o_snoop_ev;
  logic                   o_hit_ev;

  // reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  // the proof starts from this initial value, which marks its first cycle
  logic                   init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  bnt_fv_assume u_as_init_reset (.i_ok(!init_r || !i_rst_n));

  bnt_snp #(
      .NTRK(NTRK)
  ) u_snp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hp_snp_valid(i_hp_snp_valid),
      .o_hp_snp_ready(o_hp_snp_ready),
      .i_hp_snp_tag  (i_hp_snp_tag),
      .i_hp_snp_addr (i_hp_snp_addr),
      .o_hp_sr_valid (o_hp_sr_valid),
      .i_hp_sr_ready (i_hp_sr_ready),
      .o_hp_sr_op    (o_hp_sr_op),
      .o_hp_sr_tag   (o_hp_sr_tag),
      .o_hp_sr_poison(o_hp_sr_poison),
      .o_hp_sr_data  (o_hp_sr_data),
      .o_scam_valid  (o_scam_valid),
      .o_scam_laddr  (o_scam_laddr),
      .i_scam_match  (i_scam_match),
      .i_trk         (i_trk),
      .i_starve_commit(i_starve_commit),
      .i_starve_idx  (i_starve_idx),
      .o_snp_blk     (o_snp_blk),
      .o_loss_valid  (o_loss_valid),
      .o_loss_idx    (o_loss_idx),
      .o_rereq_valid (o_rereq_valid),
      .o_rereq_idx   (o_rereq_idx),
      .o_sbuf_req    (o_sbuf_req),
      .o_sbuf_slot   (o_sbuf_slot),
      .i_buf_rdata   (i_buf_rdata),
      .i_buf_rpoison (i_buf_rpoison),
      .o_snoop_ev    (o_snoop_ev),
      .o_hit_ev      (o_hit_ev)
  );

  bnt_snp_props #(
      .NTRK(NTRK)
  ) u_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hp_snp_valid(i_hp_snp_valid),
      .o_hp_snp_ready(o_hp_snp_ready),
      .i_hp_snp_tag  (i_hp_snp_tag),
      .i_hp_snp_addr (i_hp_snp_addr),
      .o_hp_sr_valid (o_hp_sr_valid),
      .i_hp_sr_ready (i_hp_sr_ready),
      .o_hp_sr_op    (o_hp_sr_op),
      .o_hp_sr_tag   (o_hp_sr_tag),
      .o_hp_sr_poison(o_hp_sr_poison),
      .o_hp_sr_data  (o_hp_sr_data),
      .o_scam_valid  (o_scam_valid),
      .o_scam_laddr  (o_scam_laddr),
      .i_scam_match  (i_scam_match),
      .i_trk         (i_trk),
      .i_starve_commit(i_starve_commit),
      .i_starve_idx  (i_starve_idx),
      .o_snp_blk     (o_snp_blk),
      .o_loss_valid  (o_loss_valid),
      .o_loss_idx    (o_loss_idx),
      .o_rereq_valid (o_rereq_valid),
      .o_rereq_idx   (o_rereq_idx),
      .o_sbuf_req    (o_sbuf_req),
      .o_sbuf_slot   (o_sbuf_slot),
      .i_buf_rdata   (i_buf_rdata),
      .i_buf_rpoison (i_buf_rpoison),
      .o_snoop_ev    (o_snoop_ev),
      .o_hit_ev      (o_hit_ev),
      .i_data_bit    (i_data_bit)
  );

  // the response queue never takes a response while full
  bnt_fv_assert u_f_rq_room (.i_ok(!i_rst_n || !u_snp.u_rq.i_in_valid || u_snp.u_rq.o_in_ready));

  // induction lemmas on the unit's own state, stated against the shadow in u_props

  localparam int RQD = 4;
  localparam int RQ_PTR_W = $clog2(RQD);
  localparam int RSP_TAG_LSB = DATA_W + 1 + TW;
  localparam int RSP_OP_LSB = RSP_TAG_LSB + SNP_TAG_W;

  logic [RQ_PTR_W:0] rq_count;
  logic [RQ_PTR_W:0] rsp_pos;
  logic [RQ_PTR_W:0] dec_pos;

  assign rq_count = u_snp.u_rq.count_r;
  assign rsp_pos  = rq_count;
  assign dec_pos  = rq_count + (RQ_PTR_W + 1)'(u_snp.rsp_vld_r);

  bnt_fv_assert u_inv_active (.i_ok(!i_rst_n || (u_snp.active_r == u_props.rst_prev_r)));
  bnt_fv_assert u_inv_decide (.i_ok(!i_rst_n || (u_snp.dec_vld_r == u_props.decide_r)));
  bnt_fv_assert u_inv_count (
      .i_ok(!i_rst_n || (32'(u_props.sq_count_r) == (32'(u_snp.dec_vld_r) +
          32'(u_snp.rsp_vld_r) + 32'(rq_count))))
  );
  bnt_fv_assert u_inv_rq_ptr (
      .i_ok(!i_rst_n || ((rq_count <= (RQ_PTR_W + 1)'(RQD)) && (u_snp.u_rq.wptr_r ==
          RQ_PTR_W'(u_snp.u_rq.rptr_r + RQ_PTR_W'(rq_count)))))
  );

  // queued responses
  for (genvar p = 0; p < RQD; p++) begin : g_rq
    logic [RSP_OP_LSB+1:0] entry;
    assign entry = u_snp.u_rq.mem_r[RQ_PTR_W'(u_snp.u_rq.rptr_r+RQ_PTR_W'(p))];
    bnt_fv_assert u_inv_rq (
        .i_ok(!i_rst_n || (32'(p) >= 32'(rq_count)) || ((u_props.sq_age_r[p] == 2'd2) &&
            (entry[RSP_OP_LSB+:2] == u_props.sq_op_r[p]) &&
            (entry[RSP_TAG_LSB+:SNP_TAG_W] == u_props.sq_tag_r[p]) &&
            (entry[DATA_W+1+:TW] == u_props.sq_idx_r[p]) &&
            ((u_props.sq_op_r[p] != SR_INV_DATA) ||
            ((entry[DATA_W] == u_props.sq_poison_r[p]) &&
            (entry[(BIT_W+1)'(i_data_bit)] == u_props.sq_bit_r[p])))))
    );
  end

  // response register and decision stage
  bnt_fv_assert u_inv_rsp (
      .i_ok(!i_rst_n || !u_snp.rsp_vld_r || ((u_props.sq_age_r[rsp_pos] == 2'd1) &&
          (u_snp.rsp_op_r == u_props.sq_op_r[rsp_pos]) &&
          (u_snp.rsp_tag_r == u_props.sq_tag_r[rsp_pos]) &&
          (u_snp.rsp_idx_r == u_props.sq_idx_r[rsp_pos])))
  );
  bnt_fv_assert u_inv_dec (
      .i_ok(!i_rst_n || !u_snp.dec_vld_r || ((u_props.sq_age_r[dec_pos] == 2'd0) &&
          (u_snp.dec_tag_r == u_props.sq_tag_r[dec_pos])))
  );

  // reachability of the cases the properties speak about
  bnt_fv_cover u_c_inv_data (.i_ok(i_rst_n && o_hp_sr_valid && (o_hp_sr_op == SR_INV_DATA)));
  bnt_fv_cover u_c_wb_pend (.i_ok(i_rst_n && o_hp_sr_valid && (o_hp_sr_op == SR_WB_PEND)));
  bnt_fv_cover u_c_credit (.i_ok(i_rst_n && u_props.rst_prev_r && !o_hp_snp_ready));
  bnt_fv_cover u_c_late (
      .i_ok(i_rst_n && o_hp_sr_valid && i_hp_sr_ready && (u_props.sq_count_r == 4))
  );

endmodule
