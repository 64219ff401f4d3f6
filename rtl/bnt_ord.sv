module bnt_ord
  import bnt_pkg::*;
#(
  parameter int NTRK = NUM_TRK,
  parameter int NCHAIN = NUM_CHAIN,
  parameter int CQD = CQ_DEPTH,
  localparam int TW = $clog2(NTRK),
  localparam int CW = $clog2(NCHAIN)
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // tracker state
  input  trk_t                i_trk [NTRK],
  input  logic [NTRK-1:0]     i_cready,

  // allocation
  input  logic                i_alloc_done,
  input  logic [TW-1:0]       i_alloc_idx,
  input  logic [CW-1:0]       i_alloc_chain,
  input  logic                i_alloc_relaxed,

  // snoop commit block
  input  logic [NTRK-1:0]     i_snp_blk,

  // grants for starved heads
  input  logic                i_grant_valid,
  input  logic [TW-1:0]       i_grant_idx,
  input  logic                i_starve_take,
  output logic                o_starve_ok,

  // segment writes, for cut-through
  input  logic                i_wseg_done,
  input  logic [TW-1:0]       i_wseg_idx,
  input  logic [STRB_W-1:0]   i_wseg_mask,
  input  logic                i_wseg_poison,
  input  logic [DATA_W-1:0]   i_wseg_data,

  // chain state
  output logic [NTRK-1:0]     o_head,
  output logic [NTRK-1:0]     o_unlink,

  // commit and post events
  output logic                o_commit_valid,
  output logic [TW-1:0]       o_commit_idx,
  output logic [BURST_W-1:0]  o_commit_burst,
  output logic                o_post_valid,
  output logic [TW-1:0]       o_post_idx,
  output logic [BURST_W-1:0]  o_post_burst,

  // buffer read
  output logic                o_cbuf_req,
  output logic [SLOT_W-1:0]   o_cbuf_slot,
  input  logic                i_cbuf_gnt,
  input  logic [DATA_W-1:0]   i_buf_rdata,
  input  logic [STRB_W-1:0]   i_buf_rmask,

  // host write data channel
  output logic                o_hp_wd_valid,
  input  logic                i_hp_wd_ready,
  output wd_op_e              o_hp_wd_op,
  output logic [HP_TAG_W-1:0] o_hp_wd_tag,
  output logic [LADDR_W-1:0]  o_hp_wd_addr,
  output logic [STRB_W-1:0]   o_hp_wd_be,
  output logic [CORE_W-1:0]   o_hp_wd_core,
  output logic                o_hp_wd_poison,
  output logic [DATA_W-1:0]   o_hp_wd_data,

  // counters
  output logic                o_stash_ev,
  output logic                o_poison_ev
);

endmodule
