module bnt_axi_in
  import bnt_pkg::*;
#(
  parameter int NTRK = NUM_TRK,
  parameter int NCHAIN = NUM_CHAIN,
  localparam int TW = $clog2(NTRK)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // aw
  input  logic                i_awvalid,
  output logic                o_awready,
  input  logic [ID_W-1:0]     i_awid,
  input  logic [ADDR_W-1:0]   i_awaddr,
  input  logic [LEN_W-1:0]    i_awlen,
  input  logic [2:0]          i_awsize,
  input  logic [1:0]          i_awburst,
  input  logic [AWUSER_W-1:0] i_awuser,

  // w
  input  logic                i_wvalid,
  output logic                o_wready,
  input  logic [DATA_W-1:0]   i_wdata,
  input  logic [STRB_W-1:0]   i_wstrb,
  input  logic                i_wlast,
  input  logic [WUSER_W-1:0]  i_wuser,

  // b
  output logic                o_bvalid,
  input  logic                i_bready,
  output logic [ID_W-1:0]     o_bid,
  output logic [1:0]          o_bresp,

  // ar
  input  logic                i_arvalid,
  output logic                o_arready,
  input  logic [ID_W-1:0]     i_arid,
  input  logic [ADDR_W-1:0]   i_araddr,
  input  logic [LEN_W-1:0]    i_arlen,
  input  logic [2:0]          i_arsize,
  input  logic [1:0]          i_arburst,

  // r
  output logic                o_rvalid,
  input  logic                i_rready,
  output logic [ID_W-1:0]     o_rid,
  output logic [DATA_W-1:0]   o_rdata,
  output logic [1:0]          o_rresp,
  output logic                o_rlast,

  // stash steering
  input  logic                i_stash_en,
  input  win_t                i_win [NUM_WIN],

  // tracker allocation
  output logic                o_alloc_valid,
  input  logic                i_alloc_ready,
  output seg_t                o_alloc_seg,
  input  logic [TW-1:0]       i_alloc_idx,

  // data slots and segment writes
  input  logic                i_wslot_vld,
  input  logic [SLOT_W-1:0]   i_wslot_idx,
  output logic                o_wslot_take,
  output logic                o_wseg_valid,
  input  logic                i_wseg_ready,
  output logic [TW-1:0]       o_wseg_idx,
  output logic [SLOT_W-1:0]   o_wseg_slot,
  output logic [STRB_W-1:0]   o_wseg_mask,
  output logic                o_wseg_poison,
  output logic [DATA_W-1:0]   o_wseg_data,

  // commit and post
  input  logic                i_commit_valid,
  input  logic [BURST_W-1:0]  i_commit_burst,
  input  logic                i_post_valid,
  input  logic [BURST_W-1:0]  i_post_burst,

  // read lines
  output logic                o_rline_valid,
  input  logic                i_rline_ready,
  output logic [LADDR_W-1:0]  o_rline_laddr,
  input  logic                i_rdat_valid,
  output logic                o_rdat_ready,
  input  logic [DATA_W-1:0]   i_rdat_data,
  input  logic                i_rdat_poison,

  // counters
  output logic                o_berr_ev,
  output logic                o_rerr_ev
);

endmodule
