module bnt_trk
  import bnt_pkg::*;
#(
  parameter int NTRK = NUM_TRK,
  localparam int TW = $clog2(NTRK)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // allocation
  input  logic                i_alloc_valid,
  output logic                o_alloc_ready,
  input  seg_t                i_alloc_seg,
  output logic [TW-1:0]       o_alloc_idx,

  // live state
  output trk_t                o_trk [NTRK],
  output logic [NTRK-1:0]     o_cready,

  // snoop cam port
  input  logic                i_scam_valid,
  input  logic [LADDR_W-1:0]  i_scam_laddr,
  output logic [NTRK-1:0]     o_scam_match,

  // read lookup port
  input  logic                i_rlook_valid,
  output logic                o_rlook_ready,
  input  logic [LADDR_W-1:0]  i_rlook_laddr,
  output logic                o_rlook_done,
  output logic                o_rlook_hit,
  output logic [TW-1:0]       o_rlook_idx,

  // segment data written
  input  logic                i_wseg_done,
  input  logic [TW-1:0]       i_wseg_idx,
  input  logic [SLOT_W-1:0]   i_wseg_slot,
  input  logic [STRB_W-1:0]   i_wseg_mask,
  input  logic                i_wseg_poison,

  // request side
  input  logic                i_issue_valid,
  input  logic [TW-1:0]       i_issue_idx,
  input  req_op_e             i_issue_op,
  input  logic                i_issue_old_new,
  input  logic [SLOT_W-1:0]   i_issue_old_slot,
  input  logic                i_beonly_valid,
  input  logic [TW-1:0]       i_beonly_idx,
  input  logic                i_grant_valid,
  input  logic [TW-1:0]       i_grant_idx,
  input  logic                i_grant_data,
  input  logic                i_grant_poison,

  // buffer
  input  logic                i_merge_valid,
  input  logic [TW-1:0]       i_merge_idx,

  // snoop
  input  logic                i_loss_valid,
  input  logic [TW-1:0]       i_loss_idx,
  input  logic                i_rereq_valid,
  input  logic [TW-1:0]       i_rereq_idx,

  // ordering
  input  logic                i_commit_valid,
  input  logic [TW-1:0]       i_commit_idx,
  input  logic                i_post_valid,
  input  logic [TW-1:0]       i_post_idx,
  input  logic [NTRK-1:0]     i_unlink,

  // reads
  input  logic                i_pin_valid,
  input  logic [TW-1:0]       i_pin_idx,
  input  logic                i_unpin_valid,
  input  logic [TW-1:0]       i_unpin_idx,

  // release
  output logic                o_rel_valid,
  output logic [TW-1:0]       o_rel_idx,
  output logic [SLOT_W-1:0]   o_rel_data_slot,
  output logic                o_rel_old_vld,
  output logic [SLOT_W-1:0]   o_rel_old_slot,

  output logic                o_starve_ev
);

endmodule
