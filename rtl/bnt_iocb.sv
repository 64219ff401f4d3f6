module bnt_iocb
  import bnt_pkg::*;
#(
    parameter int NTRK = NUM_TRK,
    parameter int NCHAIN = NUM_CHAIN,
    localparam int TW = $clog2(NTRK),
    localparam int RD_CNT_W = $clog2(NUM_RD + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // axi aw
    input  logic                i_awvalid,
    output logic                o_awready,
    input  logic [    ID_W-1:0] i_awid,
    input  logic [  ADDR_W-1:0] i_awaddr,
    input  logic [   LEN_W-1:0] i_awlen,
    input  logic [         2:0] i_awsize,
    input  logic [         1:0] i_awburst,
    input  logic                i_awlock,
    input  logic [         3:0] i_awcache,
    input  logic [         2:0] i_awprot,
    input  logic [         3:0] i_awqos,
    input  logic [         3:0] i_awregion,
    input  logic [AWUSER_W-1:0] i_awuser,

    // axi w
    input  logic               i_wvalid,
    output logic               o_wready,
    input  logic [ DATA_W-1:0] i_wdata,
    input  logic [ STRB_W-1:0] i_wstrb,
    input  logic               i_wlast,
    input  logic [WUSER_W-1:0] i_wuser,

    // axi b
    output logic            o_bvalid,
    input  logic            i_bready,
    output logic [ID_W-1:0] o_bid,
    output logic [     1:0] o_bresp,

    // axi ar
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [  ID_W-1:0] i_arid,
    input  logic [ADDR_W-1:0] i_araddr,
    input  logic [ LEN_W-1:0] i_arlen,
    input  logic [       2:0] i_arsize,
    input  logic [       1:0] i_arburst,
    input  logic              i_arlock,
    input  logic [       3:0] i_arcache,
    input  logic [       2:0] i_arprot,
    input  logic [       3:0] i_arqos,
    input  logic [       3:0] i_arregion,

    // axi r
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [  ID_W-1:0] o_rid,
    output logic [DATA_W-1:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast,

    // apb
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,
    output logic        o_irq,

    // host port
    output logic o_hp_active,

    output logic                   o_hp_req_valid,
    input  logic                   i_hp_req_ready,
    output req_op_e                o_hp_req_op,
    output logic    [HP_TAG_W-1:0] o_hp_req_tag,
    output logic    [ LADDR_W-1:0] o_hp_req_addr,

    output logic                  o_hp_wd_valid,
    input  logic                  i_hp_wd_ready,
    output wd_op_e                o_hp_wd_op,
    output logic   [HP_TAG_W-1:0] o_hp_wd_tag,
    output logic   [ LADDR_W-1:0] o_hp_wd_addr,
    output logic   [  STRB_W-1:0] o_hp_wd_be,
    output logic   [  CORE_W-1:0] o_hp_wd_core,
    output logic                  o_hp_wd_poison,
    output logic   [  DATA_W-1:0] o_hp_wd_data,

    input  logic                 i_hp_snp_valid,
    output logic                 o_hp_snp_ready,
    input  logic [SNP_TAG_W-1:0] i_hp_snp_tag,
    input  logic [  LADDR_W-1:0] i_hp_snp_addr,

    output logic                   o_hp_sr_valid,
    input  logic                   i_hp_sr_ready,
    output sr_op_e                 o_hp_sr_op,
    output logic   [SNP_TAG_W-1:0] o_hp_sr_tag,
    output logic                   o_hp_sr_poison,
    output logic   [   DATA_W-1:0] o_hp_sr_data,

    input  logic                i_hp_rsp_valid,
    output logic                o_hp_rsp_ready,
    input  logic [HP_TAG_W-1:0] i_hp_rsp_tag,

    input  logic                   i_hp_rd_valid,
    output logic                   o_hp_rd_ready,
    input  rdd_op_e                i_hp_rd_op,
    input  logic    [HP_TAG_W-1:0] i_hp_rd_tag,
    input  logic                   i_hp_rd_poison,
    input  logic    [  DATA_W-1:0] i_hp_rd_data
);

  // tracker state
  trk_t                   trk               [   NTRK];
  logic    [    NTRK-1:0] cready;
  logic    [    NTRK-1:0] head;
  logic    [    NTRK-1:0] unlink;
  logic    [    NTRK-1:0] scam_match;
  logic    [    NTRK-1:0] snp_blk;

  // allocation
  logic                   alloc_valid;
  logic                   alloc_ready;
  seg_t                   alloc_seg;
  logic    [      TW-1:0] alloc_idx;

  // w path
  logic                   wslot_vld;
  logic    [  SLOT_W-1:0] wslot_idx;
  logic                   wslot_take;
  logic                   wseg_valid;
  logic                   wseg_ready;
  logic    [      TW-1:0] wseg_idx;
  logic    [  SLOT_W-1:0] wseg_slot;
  logic    [  STRB_W-1:0] wseg_mask;
  logic                   wseg_poison;
  logic    [  DATA_W-1:0] wseg_data;
  logic                   wseg_done;

  // requests
  logic                   issue_valid;
  logic    [      TW-1:0] issue_idx;
  req_op_e                issue_op;
  logic                   issue_old_new;
  logic    [  SLOT_W-1:0] issue_old_slot;
  logic                   beonly_valid;
  logic    [      TW-1:0] beonly_idx;
  logic                   grant_valid;
  logic    [      TW-1:0] grant_idx;
  logic                   grantd_valid;
  logic    [      TW-1:0] grantd_idx;
  logic                   grantd_poison;
  logic                   oslot_vld;
  logic    [  SLOT_W-1:0] oslot_idx;
  logic                   oslot_take;
  logic                   starve_take;
  logic                   starve_ok;
  logic                   starve_commit;
  logic    [      TW-1:0] starve_commit_idx;
  logic                   starve_ev;
  logic    [NUM_PERR-1:0] perr;
  logic    [HP_TAG_W-1:0] perr_tag;

  // inbound data
  logic                   ind_valid;
  logic    [  SLOT_W-1:0] ind_slot;
  logic    [  DATA_W-1:0] ind_data;
  logic                   ind_poison;

  // snoops
  logic                   scam_valid;
  logic    [ LADDR_W-1:0] scam_laddr;
  logic                   loss_valid;
  logic    [      TW-1:0] loss_idx;
  logic                   rereq_valid;
  logic    [      TW-1:0] rereq_idx;
  logic                   sbuf_req;
  logic    [  SLOT_W-1:0] sbuf_slot;
  logic                   snoop_ev;
  logic                   hit_ev;

  // ordering
  logic                   commit_valid;
  logic    [      TW-1:0] commit_idx;
  logic    [ BURST_W-1:0] commit_burst;
  logic                   post_valid;
  logic    [      TW-1:0] post_idx;
  logic    [ BURST_W-1:0] post_burst;
  logic                   cbuf_req;
  logic    [  SLOT_W-1:0] cbuf_slot;
  logic                   cbuf_gnt;
  logic                   stash_ev;
  logic                   poison_ev;

  // release
  logic                   rel_valid;
  logic    [      TW-1:0] rel_idx;
  logic    [  SLOT_W-1:0] rel_data_slot;
  logic                   rel_old_vld;
  logic    [  SLOT_W-1:0] rel_old_slot;

  // buffer read port
  logic    [  DATA_W-1:0] buf_rdata;
  logic    [  STRB_W-1:0] buf_rmask;
  logic                   buf_rpoison;

  // reads
  logic                   rline_valid;
  logic                   rline_ready;
  logic    [ LADDR_W-1:0] rline_laddr;
  logic                   rdat_valid;
  logic                   rdat_ready;
  logic    [  DATA_W-1:0] rdat_data;
  logic                   rdat_poison;
  logic                   rlook_valid;
  logic                   rlook_ready;
  logic    [ LADDR_W-1:0] rlook_laddr;
  logic                   rlook_done;
  logic                   rlook_hit;
  logic    [      TW-1:0] rlook_idx;
  logic                   pin_valid;
  logic    [  SLOT_W-1:0] pin_slot;
  logic                   unpin_valid;
  logic    [  SLOT_W-1:0] unpin_slot;
  logic                   rslot_vld;
  logic    [  SLOT_W-1:0] rslot_idx;
  logic                   rslot_take;
  logic                   rfree_valid;
  logic    [  SLOT_W-1:0] rfree_slot;
  logic                   rbuf_req;
  logic    [  SLOT_W-1:0] rbuf_slot;
  logic                   rbuf_gnt;
  logic                   rdreq_valid;
  logic                   rdreq_ready;
  logic    [    RD_W-1:0] rdreq_entry;
  logic    [ LADDR_W-1:0] rdreq_laddr;
  logic    [RD_CNT_W-1:0] rdreq_queue;
  logic                   rdreq_more;
  logic    [  NUM_RD-1:0] rd_wait;
  logic    [  SLOT_W-1:0] rd_slot           [ NUM_RD];
  logic                   rdd_valid;
  logic    [    RD_W-1:0] rdd_entry;
  logic                   rdd_poison;
  logic                   rd_home_ev;
  logic                   rd_buf_ev;

  // control
  logic                   stash_en;
  win_t                   win               [NUM_WIN];
  logic                   berr_ev;
  logic                   rerr_ev;
  logic    [ NUM_CNT-1:0] cnt_ev;
  logic    [ NUM_IRQ-1:0] irq_ev;

  logic                   active_r;

  // host port active
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign o_hp_active = active_r;

  assign wseg_done   = wseg_valid && wseg_ready;

  bnt_axi_in #(
      .NTRK  (NTRK),
      .NCHAIN(NCHAIN)
  ) u_axi_in (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_awvalid     (i_awvalid),
      .o_awready     (o_awready),
      .i_awid        (i_awid),
      .i_awaddr      (i_awaddr),
      .i_awlen       (i_awlen),
      .i_awsize      (i_awsize),
      .i_awburst     (i_awburst),
      .i_awuser      (i_awuser),
      .i_wvalid      (i_wvalid),
      .o_wready      (o_wready),
      .i_wdata       (i_wdata),
      .i_wstrb       (i_wstrb),
      .i_wlast       (i_wlast),
      .i_wuser       (i_wuser),
      .o_bvalid      (o_bvalid),
      .i_bready      (i_bready),
      .o_bid         (o_bid),
      .o_bresp       (o_bresp),
      .i_arvalid     (i_arvalid),
      .o_arready     (o_arready),
      .i_arid        (i_arid),
      .i_araddr      (i_araddr),
      .i_arlen       (i_arlen),
      .i_arsize      (i_arsize),
      .i_arburst     (i_arburst),
      .o_rvalid      (o_rvalid),
      .i_rready      (i_rready),
      .o_rid         (o_rid),
      .o_rdata       (o_rdata),
      .o_rresp       (o_rresp),
      .o_rlast       (o_rlast),
      .i_stash_en    (stash_en),
      .i_win         (win),
      .o_alloc_valid (alloc_valid),
      .i_alloc_ready (alloc_ready),
      .o_alloc_seg   (alloc_seg),
      .i_alloc_idx   (alloc_idx),
      .i_wslot_vld   (wslot_vld),
      .i_wslot_idx   (wslot_idx),
      .o_wslot_take  (wslot_take),
      .o_wseg_valid  (wseg_valid),
      .i_wseg_ready  (wseg_ready),
      .o_wseg_idx    (wseg_idx),
      .o_wseg_slot   (wseg_slot),
      .o_wseg_mask   (wseg_mask),
      .o_wseg_poison (wseg_poison),
      .o_wseg_data   (wseg_data),
      .i_commit_valid(commit_valid),
      .i_commit_burst(commit_burst),
      .i_post_valid  (post_valid),
      .i_post_burst  (post_burst),
      .o_rline_valid (rline_valid),
      .i_rline_ready (rline_ready),
      .o_rline_laddr (rline_laddr),
      .i_rdat_valid  (rdat_valid),
      .o_rdat_ready  (rdat_ready),
      .i_rdat_data   (rdat_data),
      .i_rdat_poison (rdat_poison),
      .o_berr_ev     (berr_ev),
      .o_rerr_ev     (rerr_ev)
  );

  bnt_trk #(
      .NTRK(NTRK)
  ) u_trk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc_valid   (alloc_valid),
      .o_alloc_ready   (alloc_ready),
      .i_alloc_seg     (alloc_seg),
      .o_alloc_idx     (alloc_idx),
      .o_trk           (trk),
      .o_cready        (cready),
      .i_scam_valid    (scam_valid),
      .i_scam_laddr    (scam_laddr),
      .o_scam_match    (scam_match),
      .i_rlook_valid   (rlook_valid),
      .o_rlook_ready   (rlook_ready),
      .i_rlook_laddr   (rlook_laddr),
      .o_rlook_done    (rlook_done),
      .o_rlook_hit     (rlook_hit),
      .o_rlook_idx     (rlook_idx),
      .i_wseg_done     (wseg_done),
      .i_wseg_idx      (wseg_idx),
      .i_wseg_slot     (wseg_slot),
      .i_wseg_mask     (wseg_mask),
      .i_wseg_poison   (wseg_poison),
      .i_issue_valid   (issue_valid),
      .i_issue_idx     (issue_idx),
      .i_issue_op      (issue_op),
      .i_issue_old_new (issue_old_new),
      .i_issue_old_slot(issue_old_slot),
      .i_beonly_valid  (beonly_valid),
      .i_beonly_idx    (beonly_idx),
      .i_grant_valid   (grant_valid),
      .i_grant_idx     (grant_idx),
      .i_grantd_valid  (grantd_valid),
      .i_grantd_idx    (grantd_idx),
      .i_grantd_poison (grantd_poison),
      .i_loss_valid    (loss_valid),
      .i_loss_idx      (loss_idx),
      .i_rereq_valid   (rereq_valid),
      .i_rereq_idx     (rereq_idx),
      .i_commit_valid  (commit_valid),
      .i_commit_idx    (commit_idx),
      .i_post_valid    (post_valid),
      .i_post_idx      (post_idx),
      .i_unlink        (unlink),
      .o_rel_valid     (rel_valid),
      .o_rel_idx       (rel_idx),
      .o_rel_data_slot (rel_data_slot),
      .o_rel_old_vld   (rel_old_vld),
      .o_rel_old_slot  (rel_old_slot),
      .o_starve_ev     (starve_ev)
  );

  bnt_req #(
      .NTRK  (NTRK),
      .NCHAIN(NCHAIN)
  ) u_req (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_trk           (trk),
      .i_head          (head),
      .o_issue_valid   (issue_valid),
      .o_issue_idx     (issue_idx),
      .o_issue_op      (issue_op),
      .o_issue_old_new (issue_old_new),
      .o_issue_old_slot(issue_old_slot),
      .o_beonly_valid  (beonly_valid),
      .o_beonly_idx    (beonly_idx),
      .o_grant_valid   (grant_valid),
      .o_grant_idx     (grant_idx),
      .o_grantd_valid  (grantd_valid),
      .o_grantd_idx    (grantd_idx),
      .o_grantd_poison (grantd_poison),
      .i_loss_valid    (loss_valid),
      .i_loss_idx      (loss_idx),
      .i_oslot_vld     (oslot_vld),
      .i_oslot_idx     (oslot_idx),
      .o_oslot_take    (oslot_take),
      .o_starve_take   (starve_take),
      .i_starve_ok     (starve_ok),
      .i_rdreq_valid   (rdreq_valid),
      .o_rdreq_ready   (rdreq_ready),
      .i_rdreq_entry   (rdreq_entry),
      .i_rdreq_laddr   (rdreq_laddr),
      .i_rdreq_queue   (rdreq_queue),
      .i_rdreq_more    (rdreq_more),
      .i_rd_wait       (rd_wait),
      .i_rd_slot       (rd_slot),
      .o_rdd_valid     (rdd_valid),
      .o_rdd_entry     (rdd_entry),
      .o_rdd_poison    (rdd_poison),
      .o_ind_valid     (ind_valid),
      .o_ind_slot      (ind_slot),
      .o_ind_data      (ind_data),
      .o_ind_poison    (ind_poison),
      .o_hp_req_valid  (o_hp_req_valid),
      .i_hp_req_ready  (i_hp_req_ready),
      .o_hp_req_op     (o_hp_req_op),
      .o_hp_req_tag    (o_hp_req_tag),
      .o_hp_req_addr   (o_hp_req_addr),
      .i_hp_rsp_valid  (i_hp_rsp_valid),
      .o_hp_rsp_ready  (o_hp_rsp_ready),
      .i_hp_rsp_tag    (i_hp_rsp_tag),
      .i_hp_rd_valid   (i_hp_rd_valid),
      .o_hp_rd_ready   (o_hp_rd_ready),
      .i_hp_rd_op      (i_hp_rd_op),
      .i_hp_rd_tag     (i_hp_rd_tag),
      .i_hp_rd_poison  (i_hp_rd_poison),
      .i_hp_rd_data    (i_hp_rd_data),
      .o_perr          (perr),
      .o_perr_tag      (perr_tag)
  );

  bnt_ord #(
      .NTRK  (NTRK),
      .NCHAIN(NCHAIN)
  ) u_ord (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_trk          (trk),
      .i_cready       (cready),
      .i_alloc_done   (alloc_valid && alloc_ready),
      .i_alloc_idx    (alloc_idx),
      .i_alloc_chain  (alloc_seg.chain[$clog2(NCHAIN)-1:0]),
      .i_alloc_relaxed(alloc_seg.relaxed),
      .i_snp_blk      (snp_blk),
      .i_grant_valid  (grant_valid),
      .i_grant_idx    (grant_idx),
      .i_starve_take  (starve_take),
      .o_starve_ok    (starve_ok),
      .o_starve_commit(starve_commit),
      .o_starve_idx   (starve_commit_idx),
      .i_wseg_done    (wseg_done),
      .i_wseg_idx     (wseg_idx),
      .i_wseg_mask    (wseg_mask),
      .i_wseg_poison  (wseg_poison),
      .i_wseg_data    (wseg_data),
      .o_head         (head),
      .o_unlink       (unlink),
      .o_commit_valid (commit_valid),
      .o_commit_idx   (commit_idx),
      .o_commit_burst (commit_burst),
      .o_post_valid   (post_valid),
      .o_post_idx     (post_idx),
      .o_post_burst   (post_burst),
      .o_cbuf_req     (cbuf_req),
      .o_cbuf_slot    (cbuf_slot),
      .i_cbuf_gnt     (cbuf_gnt),
      .i_buf_rdata    (buf_rdata),
      .i_buf_rmask    (buf_rmask),
      .o_hp_wd_valid  (o_hp_wd_valid),
      .i_hp_wd_ready  (i_hp_wd_ready),
      .o_hp_wd_op     (o_hp_wd_op),
      .o_hp_wd_tag    (o_hp_wd_tag),
      .o_hp_wd_addr   (o_hp_wd_addr),
      .o_hp_wd_be     (o_hp_wd_be),
      .o_hp_wd_core   (o_hp_wd_core),
      .o_hp_wd_poison (o_hp_wd_poison),
      .o_hp_wd_data   (o_hp_wd_data),
      .o_stash_ev     (stash_ev),
      .o_poison_ev    (poison_ev)
  );

  bnt_snp #(
      .NTRK(NTRK)
  ) u_snp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hp_snp_valid (i_hp_snp_valid),
      .o_hp_snp_ready (o_hp_snp_ready),
      .i_hp_snp_tag   (i_hp_snp_tag),
      .i_hp_snp_addr  (i_hp_snp_addr),
      .o_hp_sr_valid  (o_hp_sr_valid),
      .i_hp_sr_ready  (i_hp_sr_ready),
      .o_hp_sr_op     (o_hp_sr_op),
      .o_hp_sr_tag    (o_hp_sr_tag),
      .o_hp_sr_poison (o_hp_sr_poison),
      .o_hp_sr_data   (o_hp_sr_data),
      .o_scam_valid   (scam_valid),
      .o_scam_laddr   (scam_laddr),
      .i_scam_match   (scam_match),
      .i_trk          (trk),
      .i_starve_commit(starve_commit),
      .i_starve_idx   (starve_commit_idx),
      .o_snp_blk      (snp_blk),
      .o_loss_valid   (loss_valid),
      .o_loss_idx     (loss_idx),
      .o_rereq_valid  (rereq_valid),
      .o_rereq_idx    (rereq_idx),
      .o_sbuf_req     (sbuf_req),
      .o_sbuf_slot    (sbuf_slot),
      .i_buf_rdata    (buf_rdata),
      .i_buf_rpoison  (buf_rpoison),
      .o_snoop_ev     (snoop_ev),
      .o_hit_ev       (hit_ev)
  );

  bnt_buf u_buf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_wslot_vld    (wslot_vld),
      .o_wslot_idx    (wslot_idx),
      .i_wslot_take   (wslot_take),
      .o_oslot_vld    (oslot_vld),
      .o_oslot_idx    (oslot_idx),
      .i_oslot_take   (oslot_take),
      .o_rslot_vld    (rslot_vld),
      .o_rslot_idx    (rslot_idx),
      .i_rslot_take   (rslot_take),
      .i_rel_valid    (rel_valid),
      .i_rel_data_slot(rel_data_slot),
      .i_rel_old_vld  (rel_old_vld),
      .i_rel_old_slot (rel_old_slot),
      .i_rfree_valid  (rfree_valid),
      .i_rfree_slot   (rfree_slot),
      .i_pin_valid    (pin_valid),
      .i_pin_slot     (pin_slot),
      .i_unpin_valid  (unpin_valid),
      .i_unpin_slot   (unpin_slot),
      .i_ind_valid    (ind_valid),
      .i_ind_slot     (ind_slot),
      .i_ind_data     (ind_data),
      .i_ind_poison   (ind_poison),
      .i_wseg_valid   (wseg_valid),
      .o_wseg_ready   (wseg_ready),
      .i_wseg_slot    (wseg_slot),
      .i_wseg_mask    (wseg_mask),
      .i_wseg_poison  (wseg_poison),
      .i_wseg_data    (wseg_data),
      .i_sbuf_req     (sbuf_req),
      .i_sbuf_slot    (sbuf_slot),
      .i_cbuf_req     (cbuf_req),
      .i_cbuf_slot    (cbuf_slot),
      .o_cbuf_gnt     (cbuf_gnt),
      .i_rbuf_req     (rbuf_req),
      .i_rbuf_slot    (rbuf_slot),
      .o_rbuf_gnt     (rbuf_gnt),
      .o_rdata        (buf_rdata),
      .o_rmask        (buf_rmask),
      .o_rpoison      (buf_rpoison)
  );

  bnt_rd #(
      .NTRK(NTRK)
  ) u_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rline_valid(rline_valid),
      .o_rline_ready(rline_ready),
      .i_rline_laddr(rline_laddr),
      .o_rdat_valid (rdat_valid),
      .i_rdat_ready (rdat_ready),
      .o_rdat_data  (rdat_data),
      .o_rdat_poison(rdat_poison),
      .o_rlook_valid(rlook_valid),
      .i_rlook_ready(rlook_ready),
      .o_rlook_laddr(rlook_laddr),
      .i_rlook_done (rlook_done),
      .i_rlook_hit  (rlook_hit),
      .i_rlook_idx  (rlook_idx),
      .i_trk        (trk),
      .i_post_valid (post_valid),
      .o_pin_valid  (pin_valid),
      .o_pin_slot   (pin_slot),
      .o_unpin_valid(unpin_valid),
      .o_unpin_slot (unpin_slot),
      .i_rslot_vld  (rslot_vld),
      .i_rslot_idx  (rslot_idx),
      .o_rslot_take (rslot_take),
      .o_rfree_valid(rfree_valid),
      .o_rfree_slot (rfree_slot),
      .o_rbuf_req   (rbuf_req),
      .o_rbuf_slot  (rbuf_slot),
      .i_rbuf_gnt   (rbuf_gnt),
      .i_buf_rdata  (buf_rdata),
      .i_buf_rpoison(buf_rpoison),
      .o_rdreq_valid(rdreq_valid),
      .i_rdreq_ready(rdreq_ready),
      .o_rdreq_entry(rdreq_entry),
      .o_rdreq_laddr(rdreq_laddr),
      .o_rdreq_queue(rdreq_queue),
      .o_rdreq_more (rdreq_more),
      .o_rd_wait    (rd_wait),
      .o_rd_slot    (rd_slot),
      .i_rdd_valid  (rdd_valid),
      .i_rdd_entry  (rdd_entry),
      .i_rdd_poison (rdd_poison),
      .o_rd_home_ev (rd_home_ev),
      .o_rd_buf_ev  (rd_buf_ev)
  );

  // counters and interrupt causes
  always_comb begin
    cnt_ev = '0;
    cnt_ev[CNT_COMMIT] = commit_valid;
    cnt_ev[CNT_STASH] = stash_ev;
    cnt_ev[CNT_BERR] = berr_ev;
    cnt_ev[CNT_RERR] = rerr_ev;
    cnt_ev[CNT_POISON] = poison_ev;
    cnt_ev[CNT_SNOOP] = snoop_ev;
    cnt_ev[CNT_SNP_HIT] = hit_ev;
    cnt_ev[CNT_LOSS] = loss_valid;
    cnt_ev[CNT_STARVE] = starve_ev;
    cnt_ev[CNT_RD_HOME] = rd_home_ev;
    cnt_ev[CNT_RD_BUF] = rd_buf_ev;
    cnt_ev[CNT_PERR] = |perr;
  end

  always_comb begin
    irq_ev = '0;
    irq_ev[IRQ_PERR] = |perr;
    irq_ev[IRQ_BERR] = berr_ev;
    irq_ev[IRQ_RERR] = rerr_ev;
    irq_ev[IRQ_POISON] = poison_ev;
    irq_ev[IRQ_STARVE] = starve_ev;
  end

  bnt_csr #(
      .NTRK  (NTRK),
      .NCHAIN(NCHAIN)
  ) u_csr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_psel    (i_psel),
      .i_penable (i_penable),
      .i_pwrite  (i_pwrite),
      .i_paddr   (i_paddr),
      .i_pwdata  (i_pwdata),
      .i_pstrb   (i_pstrb),
      .o_pready  (o_pready),
      .o_prdata  (o_prdata),
      .o_pslverr (o_pslverr),
      .o_stash_en(stash_en),
      .o_win     (win),
      .i_cnt_ev  (cnt_ev),
      .i_irq_ev  (irq_ev),
      .i_perr    (perr),
      .i_perr_tag(perr_tag),
      .o_irq     (o_irq)
  );

  // ignored axi and apb attributes
  logic unused_attr;
  assign unused_attr = ^{i_awlock, i_awcache, i_awprot, i_awqos, i_awregion,
                         i_arlock, i_arcache, i_arprot, i_arqos, i_arregion, i_pprot};

  // The commit queue reads a merged line's old-data slot only after the line commits, so
  // the GRANT_D write into that slot must come first.
  a_old_written_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ind_valid && cbuf_gnt |-> ind_slot != cbuf_slot);
  a_ind_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ind_valid |-> $past(
      grantd_valid || rdd_valid
  ));
  a_alloc_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc_valid |-> 32'(alloc_seg.chain) < NCHAIN);

  // sent messages held until their handshake
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_hp_req_valid && !i_hp_req_ready |=> o_hp_req_valid && $stable(
      {o_hp_req_op, o_hp_req_tag, o_hp_req_addr}
  ));
  a_wd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_hp_wd_valid && !i_hp_wd_ready |=> o_hp_wd_valid && $stable(
      {o_hp_wd_op, o_hp_wd_tag, o_hp_wd_addr, o_hp_wd_be, o_hp_wd_core, o_hp_wd_poison, o_hp_wd_data}
  ));
  a_sr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_hp_sr_valid && !i_hp_sr_ready |=> o_hp_sr_valid && $stable(
      {o_hp_sr_op, o_hp_sr_tag, o_hp_sr_poison, o_hp_sr_data}
  ));
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_bvalid && !i_bready |=> o_bvalid && $stable(
      {o_bid, o_bresp}
  ));
  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_rvalid && !i_rready |=> o_rvalid && $stable(
      {o_rid, o_rdata, o_rresp, o_rlast}
  ));

  // port states in reset and in the first cycle after it
  a_reset_ports :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_awready && !o_wready && !o_bvalid &&
    !o_arready && !o_rvalid && !o_pready && !o_pslverr && !o_irq && !o_hp_active &&
    !o_hp_req_valid && !o_hp_wd_valid && !o_hp_snp_ready && !o_hp_sr_valid &&
    !o_hp_rsp_ready && !o_hp_rd_ready);
  a_first_ports :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |=> o_awready && o_arready && o_pready &&
    o_hp_active && o_hp_snp_ready && o_hp_rsp_ready && o_hp_rd_ready);

endmodule
