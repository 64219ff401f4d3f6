module bnt_buf
  import bnt_pkg::*;
#(
  parameter int NTRK = NUM_TRK,
  parameter int NSLOT = NUM_SLOT,
  localparam int TW = $clog2(NTRK)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // tracker state, for merges
  input  trk_t                i_trk [NTRK],
  input  logic                i_loss_valid,
  input  logic [TW-1:0]       i_loss_idx,
  output logic                o_merge_valid,
  output logic [TW-1:0]       o_merge_idx,

  // slot pool
  output logic                o_wslot_vld,
  output logic [SLOT_W-1:0]   o_wslot_idx,
  input  logic                i_wslot_take,
  output logic                o_oslot_vld,
  output logic [SLOT_W-1:0]   o_oslot_idx,
  input  logic                i_oslot_take,
  output logic                o_rslot_vld,
  output logic [SLOT_W-1:0]   o_rslot_idx,
  input  logic                i_rslot_take,
  input  logic                i_rel_valid,
  input  logic [SLOT_W-1:0]   i_rel_data_slot,
  input  logic                i_rel_old_vld,
  input  logic [SLOT_W-1:0]   i_rel_old_slot,
  input  logic                i_rfree_valid,
  input  logic [SLOT_W-1:0]   i_rfree_slot,

  // write port: inbound data
  input  logic                i_ind_valid,
  input  logic [SLOT_W-1:0]   i_ind_slot,
  input  logic [DATA_W-1:0]   i_ind_data,
  input  logic                i_ind_poison,

  // write port: w segments
  input  logic                i_wseg_valid,
  output logic                o_wseg_ready,
  input  logic [SLOT_W-1:0]   i_wseg_slot,
  input  logic [STRB_W-1:0]   i_wseg_mask,
  input  logic                i_wseg_poison,
  input  logic [DATA_W-1:0]   i_wseg_data,

  // read port
  input  logic                i_sbuf_req,
  input  logic [SLOT_W-1:0]   i_sbuf_slot,
  input  logic                i_cbuf_req,
  input  logic [SLOT_W-1:0]   i_cbuf_slot,
  output logic                o_cbuf_gnt,
  input  logic                i_rbuf_req,
  input  logic [SLOT_W-1:0]   i_rbuf_slot,
  output logic                o_rbuf_gnt,
  output logic [DATA_W-1:0]   o_rdata,
  output logic [STRB_W-1:0]   o_rmask,
  output logic                o_rpoison
);

endmodule
