// ports carry the unit's own names, so a bind connects them with .*
module bnt_snp_props
  import bnt_pkg::*;
#(
    parameter int NTRK = NUM_TRK,
    localparam int TW = $clog2(NTRK),
    localparam int BIT_W = $clog2(DATA_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    // host snoop channel
    input logic                 i_hp_snp_valid,
    input logic                 o_hp_snp_ready,
    input logic [SNP_TAG_W-1:0] i_hp_snp_tag,
    input logic [  LADDR_W-1:0] i_hp_snp_addr,

    // host snoop response channel
    input logic                   o_hp_sr_valid,
    input logic                   i_hp_sr_ready,
    input sr_op_e                 o_hp_sr_op,
    input logic   [SNP_TAG_W-1:0] o_hp_sr_tag,
    input logic                   o_hp_sr_poison,
    input logic   [   DATA_W-1:0] o_hp_sr_data,

    // cam snoop port
    input logic               o_scam_valid,
    input logic [LADDR_W-1:0] o_scam_laddr,
    input logic [   NTRK-1:0] i_scam_match,

    // tracker state
    /* verilator lint_off UNUSEDSIGNAL */
    // only the fields of the snoop rules are read
    input trk_t            i_trk           [NTRK],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            i_starve_commit,
    input logic [  TW-1:0] i_starve_idx,

    // decision
    input logic [NTRK-1:0] o_snp_blk,
    input logic            o_loss_valid,
    input logic [  TW-1:0] o_loss_idx,
    input logic            o_rereq_valid,
    input logic [  TW-1:0] o_rereq_idx,

    // buffer read
    input logic              o_sbuf_req,
    input logic [SLOT_W-1:0] o_sbuf_slot,
    input logic [DATA_W-1:0] i_buf_rdata,
    input logic              i_buf_rpoison,

    // counters
    input logic o_snoop_ev,
    input logic o_hit_ev,

    // data bit followed through the pipeline, free and constant in the proof
    input logic [BIT_W-1:0] i_data_bit
);

  // snoops accepted and not answered, oldest first, more than the unit's credit allows
  localparam int SQD = 8;
  localparam int SQ_W = $clog2(SQD + 1);

  // a response is due two cycles after the decision
  localparam logic [1:0] AGE_DUE = 2'd2;

  logic                   snp_hs;
  logic                   sr_hs;
  logic                   decide_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the proof only
  logic                   rst_prev_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // the snoop rules on live state
  logic   [     NTRK-1:0] owner;
  logic                   owner_any;
  logic   [       TW-1:0] owner_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the fields of the snoop rules are read
  trk_t                   owner_trk;
  /* verilator lint_on UNUSEDSIGNAL */
  sr_op_e                 want_op;
  logic                   want_loss;

  // shadow of the responses owed
  logic   [     SQ_W-1:0] sq_count_r;
  sr_op_e                 sq_op_r    [SQD];
  logic   [SNP_TAG_W-1:0] sq_tag_r   [SQD];
  logic   [       TW-1:0] sq_idx_r   [SQD];
  logic                   sq_poison_r[SQD];
  logic                   sq_bit_r   [SQD];
  logic   [          1:0] sq_age_r   [SQD];
  logic                   head_due;
  logic                   head_loss;

  assign snp_hs = i_hp_snp_valid && o_hp_snp_ready;
  assign sr_hs  = o_hp_sr_valid && i_hp_sr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decide_r <= 1'b0;
    end else begin
      decide_r <= snp_hs;
    end
  end

  // reset of the cycle before
  always_ff @(posedge i_clk) begin
    rst_prev_r <= i_rst_n;
  end

  // owner, the matched tracker not waiting for a predecessor
  always_comb begin
    owner_idx = '0;
    for (int i = 0; i < NTRK; i++) begin
      owner[i] = i_scam_match[i] && i_trk[i].act && !i_trk[i].wait_pred;
      if (owner[i]) begin
        owner_idx = TW'(i);
      end
    end
  end

  assign owner_any = |owner;
  assign owner_trk = i_trk[owner_idx];

  // the starved commit of the decision cycle cannot be blocked, and makes the answer WB_PEND
  always_comb begin
    want_op = SR_MISS;
    if (owner_any && i_starve_commit && (i_starve_idx == owner_idx)) begin
      want_op = SR_WB_PEND;
    end else if (owner_any && !owner_trk.posted) begin
      if ((owner_trk.own == OWN_HELD) && !owner_trk.committed) begin
        want_op = owner_trk.old_here ? SR_INV_DATA : SR_INV;
      end else if (owner_trk.committed) begin
        want_op = SR_WB_PEND;
      end
    end
  end

  assign want_loss = (want_op == SR_INV) || (want_op == SR_INV_DATA);

  // responses owed, filled at the decision and when the buffer data arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_count_r <= '0;
    end else begin
      sq_count_r <= sq_count_r + SQ_W'(snp_hs) - SQ_W'(sr_hs);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < SQD; p++) begin
      sr_op_e                 op;
      logic   [SNP_TAG_W-1:0] tag;
      logic   [       TW-1:0] idx;
      logic                   poison;
      logic                   data_bit;
      logic   [          1:0] age;
      int                     src;
      int                     push_at;

      src      = sr_hs ? p + 1 : p;
      push_at  = int'(sq_count_r) - (sr_hs ? 1 : 0);
      op       = SR_MISS;
      tag      = '0;
      idx      = '0;
      poison   = 1'b0;
      data_bit = 1'b0;
      age      = '0;
      if (src < SQD) begin
        op       = sq_op_r[src];
        tag      = sq_tag_r[src];
        idx      = sq_idx_r[src];
        poison   = sq_poison_r[src];
        data_bit = sq_bit_r[src];
        age      = sq_age_r[src];
        if (age == 2'd0) begin
          op  = want_op;
          idx = owner_idx;
        end
        if (age == 2'd1) begin
          poison   = i_buf_rpoison;
          data_bit = i_buf_rdata[i_data_bit];
        end
        if (age != AGE_DUE) begin
          age = age + 2'd1;
        end
      end
      if (snp_hs && (p == push_at)) begin
        tag = i_hp_snp_tag;
        age = '0;
      end
      sq_op_r[p]     <= op;
      sq_tag_r[p]    <= tag;
      sq_idx_r[p]    <= idx;
      sq_poison_r[p] <= poison;
      sq_bit_r[p]    <= data_bit;
      sq_age_r[p]    <= age;
    end
  end

  assign head_due  = (sq_count_r != '0) && (sq_age_r[0] == AGE_DUE);
  assign head_loss = (sq_op_r[0] == SR_INV) || (sq_op_r[0] == SR_INV_DATA);

`ifdef FORMAL

  logic [BIT_W-1:0] data_bit_r;
  logic             sr_ready_prev_r;

  always_ff @(posedge i_clk) begin
    data_bit_r      <= i_data_bit;
    sr_ready_prev_r <= i_hp_sr_ready;
  end

  // the cam and the trackers as bnt_trk presents them
  bnt_fv_assume u_as_one_owner (.i_ok(!i_rst_n || ($countones(owner) <= 1)));
  for (genvar i = 0; i < NTRK; i++) begin : g_trk_env
    // the cam matches active trackers only
    bnt_fv_assume u_as_match (.i_ok(!i_rst_n || !i_scam_match[i] || i_trk[i].act));
    // a line commits while held and is never lost once committed, and posts after its commit
    bnt_fv_assume u_as_committed (
        .i_ok(!i_rst_n || !i_trk[i].act || !i_trk[i].committed || (i_trk[i].own == OWN_HELD))
    );
    bnt_fv_assume u_as_posted (.i_ok(!i_rst_n || !i_trk[i].posted || i_trk[i].committed));
  end

  // bnt_ord's starved commit names a held line that has not committed
  bnt_fv_assume u_as_starve_commit (
      .i_ok(!i_rst_n || !i_starve_commit || (i_trk[i_starve_idx].act &&
          (i_trk[i_starve_idx].own == OWN_HELD) && !i_trk[i_starve_idx].committed))
  );

  // one bit of the data is followed
  bnt_fv_assume u_as_data_bit (.i_ok(!i_rst_n || !rst_prev_r || (i_data_bit == data_bit_r)));

  // answers by the snoop rules, in snoop order, at the fixed latency
  bnt_fv_assert u_f_answer (
      .i_ok(!i_rst_n || !o_hp_sr_valid || (head_due && (o_hp_sr_op == sq_op_r[0]) &&
          (o_hp_sr_tag == sq_tag_r[0]) && ((sq_op_r[0] != SR_INV_DATA) ||
          ((o_hp_sr_poison == sq_poison_r[0]) && (o_hp_sr_data[i_data_bit] == sq_bit_r[0])))))
  );
  bnt_fv_assert u_f_latency (.i_ok(!i_rst_n || !head_due || o_hp_sr_valid));
  bnt_fv_assert u_f_owed (.i_ok(!i_rst_n || (sq_count_r < SQ_W'(SQD))));

  // decision cycle outputs
  bnt_fv_assert u_f_blk (.i_ok(!i_rst_n || (o_snp_blk == (decide_r ? i_scam_match : '0))));
  bnt_fv_assert u_f_loss (
      .i_ok(!i_rst_n || ((o_loss_valid == (decide_r && want_loss)) &&
          (!o_loss_valid || ((o_loss_idx == owner_idx) && i_trk[o_loss_idx].act &&
          (i_trk[o_loss_idx].own == OWN_HELD) && !i_trk[o_loss_idx].committed))))
  );
  bnt_fv_assert u_f_sbuf (
      .i_ok(!i_rst_n || ((o_sbuf_req == (decide_r && (want_op == SR_INV_DATA))) &&
          (!o_sbuf_req || (o_sbuf_slot == owner_trk.old_slot))))
  );
  bnt_fv_assert u_f_rereq (
      .i_ok(!i_rst_n || ((o_rereq_valid == (sr_hs && head_loss)) &&
          (!o_rereq_valid || (o_rereq_idx == sq_idx_r[0]))))
  );
  bnt_fv_assert u_f_events (
      .i_ok(!i_rst_n || ((o_snoop_ev == decide_r) &&
          (o_hit_ev == (decide_r && (want_op != SR_MISS)))))
  );
  bnt_fv_assert u_f_cam (
      .i_ok(!i_rst_n || ((o_scam_valid == snp_hs) && (!snp_hs || (o_scam_laddr == i_hp_snp_addr))))
  );

  // the credit is low in reset, and high again one cycle after the home took a response
  bnt_fv_assert u_f_ready_reset (.i_ok(!i_rst_n || rst_prev_r || !o_hp_snp_ready));
  bnt_fv_assert u_f_ready (.i_ok(!i_rst_n || !rst_prev_r || !sr_ready_prev_r || o_hp_snp_ready));

`else

  // answers by the snoop rules, in snoop order, at the fixed latency
  a_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hp_sr_valid |-> head_due && o_hp_sr_op == sq_op_r[0] && o_hp_sr_tag == sq_tag_r[0] &&
      (sq_op_r[0] != SR_INV_DATA || o_hp_sr_poison == sq_poison_r[0] &&
      o_hp_sr_data[i_data_bit] == sq_bit_r[0]));
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_due |-> o_hp_sr_valid);
  a_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sq_count_r < SQ_W'(SQD));

  // decision cycle outputs
  a_blk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snp_blk == (decide_r ? i_scam_match : '0));
  a_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_loss_valid == (decide_r && want_loss) and
      (o_loss_valid |-> o_loss_idx == owner_idx && i_trk[o_loss_idx].act &&
      i_trk[o_loss_idx].own == OWN_HELD && !i_trk[o_loss_idx].committed));
  a_sbuf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sbuf_req == (decide_r && want_op == SR_INV_DATA) and
      (o_sbuf_req |-> o_sbuf_slot == owner_trk.old_slot));
  a_rereq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rereq_valid == (sr_hs && head_loss) and (o_rereq_valid |-> o_rereq_idx == sq_idx_r[0]));
  a_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snoop_ev == decide_r && o_hit_ev == (decide_r && want_op != SR_MISS));
  a_cam :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_scam_valid == snp_hs and (snp_hs |-> o_scam_laddr == i_hp_snp_addr));

  // the credit is low in reset, and high again one cycle after the home took a response
  a_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_hp_snp_ready);
  a_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_hp_sr_ready |=> o_hp_snp_ready);

`endif

endmodule
