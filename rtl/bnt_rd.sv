module bnt_rd
  import bnt_pkg::*;
#(
  parameter int NTRK = NUM_TRK,
  localparam int TW = $clog2(NTRK)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // read lines, in ar order
  input  logic                i_rline_valid,
  output logic                o_rline_ready,
  input  logic [LADDR_W-1:0]  i_rline_laddr,
  output logic                o_rdat_valid,
  input  logic                i_rdat_ready,
  output logic [DATA_W-1:0]   o_rdat_data,
  output logic                o_rdat_poison,

  // tracker lookup and pins
  output logic                o_rlook_valid,
  input  logic                i_rlook_ready,
  output logic [LADDR_W-1:0]  o_rlook_laddr,
  input  logic                i_rlook_done,
  input  logic                i_rlook_hit,
  input  logic [TW-1:0]       i_rlook_idx,
  input  trk_t                i_trk [NTRK],
  input  logic                i_post_valid,
  output logic                o_pin_valid,
  output logic [TW-1:0]       o_pin_idx,
  output logic                o_unpin_valid,
  output logic [TW-1:0]       o_unpin_idx,

  // read slots and buffer reads
  input  logic                i_rslot_vld,
  input  logic [SLOT_W-1:0]   i_rslot_idx,
  output logic                o_rslot_take,
  output logic                o_rfree_valid,
  output logic [SLOT_W-1:0]   o_rfree_slot,
  output logic                o_rbuf_req,
  output logic [SLOT_W-1:0]   o_rbuf_slot,
  input  logic                i_rbuf_gnt,
  input  logic [DATA_W-1:0]   i_buf_rdata,
  input  logic                i_buf_rpoison,

  // rd_once requests
  output logic                o_rdreq_valid,
  input  logic                i_rdreq_ready,
  output logic [RD_W-1:0]     o_rdreq_entry,
  output logic [LADDR_W-1:0]  o_rdreq_laddr,
  output logic [NUM_RD-1:0]   o_rd_wait,
  output logic [SLOT_W-1:0]   o_rd_slot [NUM_RD],
  input  logic                i_rdd_valid,
  input  logic [RD_W-1:0]     i_rdd_entry,
  input  logic                i_rdd_poison,

  // counters
  output logic                o_rd_home_ev,
  output logic                o_rd_buf_ev
);

endmodule
