module bnt_snp
  import bnt_pkg::*;
#(
  parameter int NTRK = NUM_TRK,
  localparam int TW = $clog2(NTRK)
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // host snoop channel
  input  logic                 i_hp_snp_valid,
  output logic                 o_hp_snp_ready,
  input  logic [SNP_TAG_W-1:0] i_hp_snp_tag,
  input  logic [LADDR_W-1:0]   i_hp_snp_addr,

  // host snoop response channel
  output logic                 o_hp_sr_valid,
  input  logic                 i_hp_sr_ready,
  output sr_op_e               o_hp_sr_op,
  output logic [SNP_TAG_W-1:0] o_hp_sr_tag,
  output logic                 o_hp_sr_poison,
  output logic [DATA_W-1:0]    o_hp_sr_data,

  // cam snoop port
  output logic                 o_scam_valid,
  output logic [LADDR_W-1:0]   o_scam_laddr,
  input  logic [NTRK-1:0]      i_scam_match,

  // tracker state
  input  trk_t                 i_trk [NTRK],

  // decision
  output logic [NTRK-1:0]      o_snp_blk,
  output logic                 o_loss_valid,
  output logic [TW-1:0]        o_loss_idx,
  output logic                 o_rereq_valid,
  output logic [TW-1:0]        o_rereq_idx,

  // buffer read
  output logic                 o_sbuf_req,
  output logic [SLOT_W-1:0]    o_sbuf_slot,
  input  logic [DATA_W-1:0]    i_buf_rdata,
  input  logic                 i_buf_rpoison,

  // counters
  output logic                 o_snoop_ev,
  output logic                 o_hit_ev
);

endmodule
