module bnt_req
  import bnt_pkg::*;
#(
  parameter int NTRK = NUM_TRK,
  parameter int NCHAIN = NUM_CHAIN,
  localparam int TW = $clog2(NTRK)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // tracker state
  input  trk_t                i_trk [NTRK],
  input  logic [NTRK-1:0]     i_head,

  // tracker events
  output logic                o_issue_valid,
  output logic [TW-1:0]       o_issue_idx,
  output req_op_e             o_issue_op,
  output logic                o_issue_old_new,
  output logic [SLOT_W-1:0]   o_issue_old_slot,
  output logic                o_beonly_valid,
  output logic [TW-1:0]       o_beonly_idx,
  output logic                o_grant_valid,
  output logic [TW-1:0]       o_grant_idx,
  output logic                o_grant_data,
  output logic                o_grant_poison,
  input  logic                i_loss_valid,
  input  logic [TW-1:0]       i_loss_idx,

  // old-data slots
  input  logic                i_oslot_vld,
  input  logic [SLOT_W-1:0]   i_oslot_idx,
  output logic                o_oslot_take,

  // starved reservations
  output logic                o_starve_take,
  input  logic                i_starve_ok,

  // reads
  input  logic                i_rdreq_valid,
  output logic                o_rdreq_ready,
  input  logic [RD_W-1:0]     i_rdreq_entry,
  input  logic [LADDR_W-1:0]  i_rdreq_laddr,
  input  logic [NUM_RD-1:0]   i_rd_wait,
  input  logic [SLOT_W-1:0]   i_rd_slot [NUM_RD],
  output logic                o_rdd_valid,
  output logic [RD_W-1:0]     o_rdd_entry,
  output logic                o_rdd_poison,

  // inbound data to the buffer
  output logic                o_ind_valid,
  output logic [SLOT_W-1:0]   o_ind_slot,
  output logic [DATA_W-1:0]   o_ind_data,
  output logic                o_ind_poison,

  // host request channel
  output logic                o_hp_req_valid,
  input  logic                i_hp_req_ready,
  output req_op_e             o_hp_req_op,
  output logic [HP_TAG_W-1:0] o_hp_req_tag,
  output logic [LADDR_W-1:0]  o_hp_req_addr,

  // host response channel
  input  logic                i_hp_rsp_valid,
  output logic                o_hp_rsp_ready,
  input  logic [HP_TAG_W-1:0] i_hp_rsp_tag,

  // host read data channel
  input  logic                i_hp_rd_valid,
  output logic                o_hp_rd_ready,
  input  rdd_op_e             i_hp_rd_op,
  input  logic [HP_TAG_W-1:0] i_hp_rd_tag,
  input  logic                i_hp_rd_poison,
  input  logic [DATA_W-1:0]   i_hp_rd_data,

  // protocol errors
  output logic [NUM_PERR-1:0] o_perr,
  output logic [HP_TAG_W-1:0] o_perr_tag
);

endmodule
