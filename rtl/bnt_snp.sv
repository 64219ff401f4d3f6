module bnt_snp
  import bnt_pkg::*;
#(
    parameter  int NTRK = NUM_TRK,
    localparam int TW   = $clog2(NTRK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // host snoop channel
    input  logic                 i_hp_snp_valid,
    output logic                 o_hp_snp_ready,
    input  logic [SNP_TAG_W-1:0] i_hp_snp_tag,
    input  logic [  LADDR_W-1:0] i_hp_snp_addr,

    // host snoop response channel
    output logic                   o_hp_sr_valid,
    input  logic                   i_hp_sr_ready,
    output sr_op_e                 o_hp_sr_op,
    output logic   [SNP_TAG_W-1:0] o_hp_sr_tag,
    output logic                   o_hp_sr_poison,
    output logic   [   DATA_W-1:0] o_hp_sr_data,

    // cam snoop port
    output logic               o_scam_valid,
    output logic [LADDR_W-1:0] o_scam_laddr,
    input  logic [   NTRK-1:0] i_scam_match,

    // tracker state, and the starved commit of this cycle
    input trk_t          i_trk          [NTRK],
    input logic          i_starve_commit,
    input logic [TW-1:0] i_starve_idx,

    // decision
    output logic [NTRK-1:0] o_snp_blk,
    output logic            o_loss_valid,
    output logic [  TW-1:0] o_loss_idx,
    output logic            o_rereq_valid,
    output logic [  TW-1:0] o_rereq_idx,

    // buffer read
    output logic              o_sbuf_req,
    output logic [SLOT_W-1:0] o_sbuf_slot,
    input  logic [DATA_W-1:0] i_buf_rdata,
    input  logic              i_buf_rpoison,

    // counters
    output logic o_snoop_ev,
    output logic o_hit_ev
);

  localparam int RQ_DEPTH = 4;
  localparam int RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int CREDIT_W = RQ_CNT_W + 1;

  // queued response
  typedef struct packed {
    sr_op_e               op;
    logic [SNP_TAG_W-1:0] tag;
    logic [TW-1:0]        idx;
    logic                 poison;
    logic [DATA_W-1:0]    data;
  } rsp_t;

  localparam int RSP_W = $bits(rsp_t);

  logic                   active_r;
  logic                   snp_hs;

  // decision stage
  logic                   dec_vld_r;
  logic   [SNP_TAG_W-1:0] dec_tag_r;
  logic   [     NTRK-1:0] owner;
  logic   [     NTRK-1:0] starve_now;
  logic   [     NTRK-1:0] st_inv;
  logic   [     NTRK-1:0] st_inv_data;
  logic   [     NTRK-1:0] st_wb_pend;
  logic                   hit_inv;
  logic                   hit_inv_data;
  logic                   hit_wb_pend;
  logic   [       TW-1:0] owner_idx;
  logic   [   SLOT_W-1:0] owner_slot;
  sr_op_e                 dec_op;

  // response stage
  logic                   rsp_vld_r;
  sr_op_e                 rsp_op_r;
  logic   [SNP_TAG_W-1:0] rsp_tag_r;
  logic   [       TW-1:0] rsp_idx_r;
  rsp_t                   rsp_in;
  rsp_t                   rsp_out;
  logic                   rq_in_ready;
  logic                   rq_valid;
  logic   [ RQ_CNT_W-1:0] rq_count;
  logic                   rq_full;
  logic                   rq_empty;
  logic   [ CREDIT_W-1:0] in_flight;
  logic                   sr_hs;

  // ready outside reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  // credit over the pipeline and the queue
  assign in_flight = CREDIT_W'(rq_count) + CREDIT_W'(dec_vld_r) + CREDIT_W'(rsp_vld_r);
  assign o_hp_snp_ready = active_r && (in_flight < CREDIT_W'(RQ_DEPTH));
  assign snp_hs = i_hp_snp_valid && o_hp_snp_ready;

  // handshake stage
  assign o_scam_valid = snp_hs;
  assign o_scam_laddr = i_hp_snp_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_vld_r <= 1'b0;
    end else begin
      dec_vld_r <= snp_hs;
    end
  end

  always_ff @(posedge i_clk) begin
    if (snp_hs) begin
      dec_tag_r <= i_hp_snp_tag;
    end
  end

  // decision stage, on live state
  // A starved line commits in the cycle after its grant and cannot be blocked, so a snoop
  // that decides in that cycle sees it as committed.
  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      starve_now[i] = i_starve_commit && (i_starve_idx == TW'(i));
      owner[i] = i_scam_match[i] && i_trk[i].act && !i_trk[i].wait_pred;
      st_inv[i] = (i_trk[i].own == OWN_HELD) && !i_trk[i].committed && !i_trk[i].old_here;
      st_inv_data[i] = (i_trk[i].own == OWN_HELD) && !i_trk[i].committed && i_trk[i].old_here;
      st_wb_pend[i] = i_trk[i].committed && !i_trk[i].posted;
    end
  end

  assign hit_inv = |(owner & st_inv & ~starve_now);
  assign hit_inv_data = |(owner & st_inv_data & ~starve_now);
  assign hit_wb_pend = |(owner & (st_wb_pend | starve_now));

  always_comb begin
    owner_idx  = '0;
    owner_slot = '0;
    for (int i = 0; i < NTRK; i++) begin
      if (owner[i]) begin
        owner_idx  = owner_idx | TW'(i);
        owner_slot = owner_slot | i_trk[i].old_slot;
      end
    end
  end

  always_comb begin
    if (hit_inv_data) begin
      dec_op = SR_INV_DATA;
    end else if (hit_inv) begin
      dec_op = SR_INV;
    end else if (hit_wb_pend) begin
      dec_op = SR_WB_PEND;
    end else begin
      dec_op = SR_MISS;
    end
  end

  assign o_snp_blk = dec_vld_r ? i_scam_match : '0;
  assign o_loss_valid = dec_vld_r && (hit_inv || hit_inv_data);
  assign o_loss_idx = owner_idx;
  assign o_sbuf_req = dec_vld_r && hit_inv_data;
  assign o_sbuf_slot = owner_slot;
  assign o_snoop_ev = dec_vld_r;
  assign o_hit_ev = dec_vld_r && (hit_inv || hit_inv_data || hit_wb_pend);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_vld_r <= 1'b0;
    end else begin
      rsp_vld_r <= dec_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_vld_r) begin
      rsp_op_r  <= dec_op;
      rsp_tag_r <= dec_tag_r;
      rsp_idx_r <= owner_idx;
    end
  end

  // response stage, buffer data arrives
  always_comb begin
    rsp_in.op     = rsp_op_r;
    rsp_in.tag    = rsp_tag_r;
    rsp_in.idx    = rsp_idx_r;
    rsp_in.poison = 1'b0;
    rsp_in.data   = '0;
    if (rsp_op_r == SR_INV_DATA) begin
      rsp_in.poison = i_buf_rpoison;
      rsp_in.data   = i_buf_rdata;
    end
  end

  bnt_fifo #(
      .WIDTH          (RSP_W),
      .DEPTH          (RQ_DEPTH),
      .CHECK_IN_STABLE(1'b0)
  ) u_rq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (rsp_vld_r),
      .o_in_ready (rq_in_ready),
      .i_in_data  (rsp_in),
      .o_out_valid(rq_valid),
      .i_out_ready(i_hp_sr_ready),
      .o_out_data (rsp_out),
      .o_count    (rq_count),
      .o_full     (rq_full),
      .o_empty    (rq_empty)
  );

  assign o_hp_sr_valid = rq_valid;
  assign o_hp_sr_op = rsp_out.op;
  assign o_hp_sr_tag = rsp_out.tag;
  assign o_hp_sr_poison = rsp_out.poison;
  assign o_hp_sr_data = rsp_out.data;

  // re-request allowed after the loss answer is taken
  assign sr_hs = rq_valid && i_hp_sr_ready;
  assign o_rereq_valid = sr_hs && ((rsp_out.op == SR_INV) || (rsp_out.op == SR_INV_DATA));
  assign o_rereq_idx = rsp_out.idx;

  // one owner per line
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_vld_r |-> $onehot0(owner));

  // credit
  a_rq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_vld_r |-> rq_in_ready);
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight <= CREDIT_W'(RQ_DEPTH));
  a_empty_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_empty == !rq_valid);
  a_full_no_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_full |-> !o_hp_snp_ready);
  a_ready_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && !o_hp_snp_ready |-> in_flight == CREDIT_W'(RQ_DEPTH));

  // snoop response channel
  a_sr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_hp_sr_valid && !i_hp_sr_ready |=> o_hp_sr_valid && $stable(
      o_hp_sr_op
  ) && $stable(
      o_hp_sr_tag
  ) && $stable(
      o_hp_sr_poison
  ) && $stable(
      o_hp_sr_data
  ));

  // decision outputs only for a snoop in decision
  a_loss_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_loss_valid |-> i_trk[o_loss_idx].own == OWN_HELD && !i_trk[o_loss_idx].committed);
  a_blk_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dec_vld_r |-> o_snp_blk == '0);

endmodule
