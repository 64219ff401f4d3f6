module bnt_axi_in
  import bnt_pkg::*;
#(
    parameter int NTRK = NUM_TRK,
    parameter int NCHAIN = NUM_CHAIN,
    localparam int TW = $clog2(NTRK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // aw
    input  logic                i_awvalid,
    output logic                o_awready,
    input  logic [    ID_W-1:0] i_awid,
    input  logic [  ADDR_W-1:0] i_awaddr,
    input  logic [   LEN_W-1:0] i_awlen,
    input  logic [         2:0] i_awsize,
    input  logic [         1:0] i_awburst,
    input  logic [AWUSER_W-1:0] i_awuser,

    // w
    input  logic               i_wvalid,
    output logic               o_wready,
    input  logic [ DATA_W-1:0] i_wdata,
    input  logic [ STRB_W-1:0] i_wstrb,
    input  logic               i_wlast,
    input  logic [WUSER_W-1:0] i_wuser,

    // b
    output logic            o_bvalid,
    input  logic            i_bready,
    output logic [ID_W-1:0] o_bid,
    output logic [     1:0] o_bresp,

    // ar
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [  ID_W-1:0] i_arid,
    input  logic [ADDR_W-1:0] i_araddr,
    input  logic [ LEN_W-1:0] i_arlen,
    input  logic [       2:0] i_arsize,
    input  logic [       1:0] i_arburst,

    // r
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [  ID_W-1:0] o_rid,
    output logic [DATA_W-1:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast,

    // stash steering
    input logic i_stash_en,
    input win_t i_win     [NUM_WIN],

    // tracker allocation
    output logic          o_alloc_valid,
    input  logic          i_alloc_ready,
    output seg_t          o_alloc_seg,
    input  logic [TW-1:0] i_alloc_idx,

    // data slots and segment writes
    input  logic              i_wslot_vld,
    input  logic [SLOT_W-1:0] i_wslot_idx,
    output logic              o_wslot_take,
    output logic              o_wseg_valid,
    input  logic              i_wseg_ready,
    output logic [    TW-1:0] o_wseg_idx,
    output logic [SLOT_W-1:0] o_wseg_slot,
    output logic [STRB_W-1:0] o_wseg_mask,
    output logic              o_wseg_poison,
    output logic [DATA_W-1:0] o_wseg_data,

    // commit and post
    input logic               i_commit_valid,
    input logic [BURST_W-1:0] i_commit_burst,
    input logic               i_post_valid,
    input logic [BURST_W-1:0] i_post_burst,

    // read lines
    output logic               o_rline_valid,
    input  logic               i_rline_ready,
    output logic [LADDR_W-1:0] o_rline_laddr,
    input  logic               i_rdat_valid,
    output logic               o_rdat_ready,
    input  logic [ DATA_W-1:0] i_rdat_data,
    input  logic               i_rdat_poison,

    // counters
    output logic o_berr_ev,
    output logic o_rerr_ev
);

  localparam int AQ_DEPTH = 2;
  localparam int WTAG_W = AWUSER_W + CHAIN_W + BURST_W;
  localparam int AQ_W = ADDR_W + LEN_W + SIZE_W + BURST_TYPE_W + WTAG_W;
  localparam int AQ_CNT_W = $clog2(AQ_DEPTH + 1);
  localparam int CMP_W = 1 << $clog2(LADDR_W);

  // aw acceptance
  logic active_r;
  logic aw_take;
  logic map_ok;
  logic [CHAIN_W-1:0] map_chain;
  logic free_ok;
  logic [BURST_W-1:0] free_idx;
  logic [NUM_BURST-1:0] head;

  // b handshake
  logic b_take;
  logic [ID_W-1:0] b_id;
  logic [BURST_W-1:0] b_burst;

  // aw queue
  logic aq_in_ready;
  logic aq_valid;
  logic aq_ready;
  logic [AQ_W-1:0] aq_data;
  logic [AQ_CNT_W-1:0] unused_aq_count;
  logic unused_aq_full;
  logic unused_aq_empty;
  logic [ADDR_W-1:0] aq_addr;
  logic [LEN_W-1:0] aq_len;
  logic [SIZE_W-1:0] aq_size;
  logic [BURST_TYPE_W-1:0] aq_burst;
  logic [WTAG_W-1:0] aq_tag;

  // segments
  logic seg_valid;
  logic seg_ready;
  logic [LADDR_W-1:0] seg_laddr;
  logic [OFFS_W-1:0] seg_beats;
  logic seg_covered;
  logic seg_last;
  logic [AWUSER_W-1:0] seg_user;
  logic [CHAIN_W-1:0] seg_chain;
  logic [BURST_W-1:0] seg_burst;

  // stash steering
  logic [NUM_WIN-1:0] win_hit;
  logic [CORE_W-1:0] win_core;
  logic user_stash;

  // allocation register
  logic s1_vld_r;
  seg_t s1_seg_r;
  logic [OFFS_W-1:0] s1_beats_r;
  logic s1_ready;
  logic alloc_take;

  // same-id write wait for reads
  logic [NUM_BURST-1:0] ar_wait;
  logic [NUM_BURST-1:0] ucmt;

  // poisoned beats
  logic poison_valid;
  logic [BURST_W-1:0] poison_burst;

  // aw and ar ready from the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign o_awready = active_r && aq_in_ready && map_ok && free_ok;
  assign aw_take   = i_awvalid && o_awready;

  bnt_chain_map #(
      .NCHAIN(NCHAIN)
  ) u_chain_map (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_aw_id   (i_awid),
      .o_aw_ok   (map_ok),
      .o_aw_chain(map_chain),
      .i_aw_take (aw_take),
      .i_aw_burst(free_idx),
      .i_b_take  (b_take),
      .i_b_id    (b_id),
      .i_b_burst (b_burst),
      .o_head    (head)
  );

  bnt_axi_btab u_btab (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_aw_take     (aw_take),
      .i_aw_id       (i_awid),
      .o_free_ok     (free_ok),
      .o_free_idx    (free_idx),
      .i_alloc_valid (alloc_take),
      .i_alloc_burst (s1_seg_r.burst),
      .i_alloc_last  (s1_seg_r.last),
      .i_commit_valid(i_commit_valid),
      .i_commit_burst(i_commit_burst),
      .i_post_valid  (i_post_valid),
      .i_post_burst  (i_post_burst),
      .i_poison_valid(poison_valid),
      .i_poison_burst(poison_burst),
      .i_head        (head),
      .o_bvalid      (o_bvalid),
      .i_bready      (i_bready),
      .o_bid         (o_bid),
      .o_bresp       (o_bresp),
      .o_b_take      (b_take),
      .o_b_id        (b_id),
      .o_b_burst     (b_burst),
      .o_berr_ev     (o_berr_ev),
      .i_ar_id       (i_arid),
      .o_ar_wait     (ar_wait),
      .o_ucmt        (ucmt)
  );

  // aw queue, the prefetch for the splitter
  bnt_fifo #(
      .WIDTH          (AQ_W),
      .DEPTH          (AQ_DEPTH),
      .CHECK_IN_STABLE(1'b0)
  ) u_awq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (aw_take),
      .o_in_ready (aq_in_ready),
      .i_in_data  ({i_awaddr, i_awlen, i_awsize, i_awburst, i_awuser, map_chain, free_idx}),
      .o_out_valid(aq_valid),
      .i_out_ready(aq_ready),
      .o_out_data (aq_data),
      .o_count    (unused_aq_count),
      .o_full     (unused_aq_full),
      .o_empty    (unused_aq_empty)
  );

  assign {aq_addr, aq_len, aq_size, aq_burst, aq_tag} = aq_data;

  bnt_axi_split #(
      .TAG_W (WTAG_W),
      .BEAT_W(OFFS_W)
  ) u_split (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_burst_valid(aq_valid),
      .o_burst_ready(aq_ready),
      .i_burst_addr (aq_addr),
      .i_burst_len  (aq_len),
      .i_burst_size (aq_size),
      .i_burst_type (aq_burst),
      .i_burst_tag  (aq_tag),
      .o_seg_valid  (seg_valid),
      .i_seg_ready  (seg_ready),
      .o_seg_laddr  (seg_laddr),
      .o_seg_beats  (seg_beats),
      .o_seg_covered(seg_covered),
      .o_seg_last   (seg_last),
      .o_seg_tag    ({seg_user, seg_chain, seg_burst})
  );

  // line compare as a tree of halves, since a ripple chain misses the clock
  function automatic logic line_ge(input logic [LADDR_W-1:0] a, input logic [LADDR_W-1:0] b);
    logic [CMP_W-1:0] gt;
    logic [CMP_W-1:0] eq;
    gt = '0;
    eq = '1;
    for (int i = 0; i < LADDR_W; i++) begin
      gt[i] = a[i] && !b[i];
      eq[i] = a[i] == b[i];
    end
    for (int w = CMP_W; w > 1; w = w / 2) begin
      for (int i = 0; i < w / 2; i++) begin
        gt[i] = gt[2*i+1] || (eq[2*i+1] && gt[2*i]);
        eq[i] = eq[2*i+1] && eq[2*i];
      end
    end
    return gt[0] || eq[0];
  endfunction

  // window compare stage
  always_comb begin
    for (int w = 0; w < NUM_WIN; w++) begin
      win_hit[w] = i_win[w].en && line_ge(seg_laddr, i_win[w].base) &&
          line_ge(i_win[w].limit, seg_laddr);
    end
    win_core = '0;
    for (int w = NUM_WIN - 1; w >= 0; w--) begin
      if (win_hit[w]) begin
        win_core = i_win[w].core;
      end
    end
  end

  assign user_stash = seg_user[AWUSER_STASH];
  assign s1_ready   = !s1_vld_r || i_alloc_ready;
  assign seg_ready  = s1_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_vld_r <= 1'b0;
    end else if (s1_ready) begin
      s1_vld_r <= seg_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seg_valid && s1_ready) begin
      s1_seg_r.laddr <= seg_laddr;
      s1_seg_r.chain <= seg_chain;
      s1_seg_r.burst <= seg_burst;
      s1_seg_r.relaxed <= seg_user[AWUSER_RELAXED];
      s1_seg_r.stash <= i_stash_en && (user_stash || (win_hit != '0));
      s1_seg_r.core <= user_stash ? seg_user[AWUSER_CORE_LSB+:CORE_W] : win_core;
      s1_seg_r.covered <= seg_covered;
      s1_seg_r.last <= seg_last;
      s1_beats_r <= seg_beats;
    end
  end

  assign o_alloc_valid = s1_vld_r;
  assign o_alloc_seg = s1_seg_r;
  assign alloc_take = o_alloc_valid && i_alloc_ready;

  bnt_axi_wpath #(
      .NTRK(NTRK)
  ) u_wpath (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_seg_valid   (alloc_take),
      .i_seg_idx     (i_alloc_idx),
      .i_seg_beats   (s1_beats_r),
      .i_seg_burst   (s1_seg_r.burst),
      .i_seg_last    (s1_seg_r.last),
      .i_wvalid      (i_wvalid),
      .o_wready      (o_wready),
      .i_wdata       (i_wdata),
      .i_wstrb       (i_wstrb),
      .i_wlast       (i_wlast),
      .i_wuser       (i_wuser),
      .i_wslot_vld   (i_wslot_vld),
      .i_wslot_idx   (i_wslot_idx),
      .o_wslot_take  (o_wslot_take),
      .o_wseg_valid  (o_wseg_valid),
      .i_wseg_ready  (i_wseg_ready),
      .o_wseg_idx    (o_wseg_idx),
      .o_wseg_slot   (o_wseg_slot),
      .o_wseg_mask   (o_wseg_mask),
      .o_wseg_poison (o_wseg_poison),
      .o_wseg_data   (o_wseg_data),
      .o_poison_valid(poison_valid),
      .o_poison_burst(poison_burst)
  );

  bnt_axi_rpath u_rpath (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_active     (active_r),
      .i_arvalid    (i_arvalid),
      .o_arready    (o_arready),
      .i_arid       (i_arid),
      .i_araddr     (i_araddr),
      .i_arlen      (i_arlen),
      .i_arsize     (i_arsize),
      .i_arburst    (i_arburst),
      .i_ar_wait    (ar_wait),
      .i_ucmt       (ucmt),
      .o_rline_valid(o_rline_valid),
      .i_rline_ready(i_rline_ready),
      .o_rline_laddr(o_rline_laddr),
      .i_rdat_valid (i_rdat_valid),
      .o_rdat_ready (o_rdat_ready),
      .i_rdat_data  (i_rdat_data),
      .i_rdat_poison(i_rdat_poison),
      .o_rvalid     (o_rvalid),
      .i_rready     (i_rready),
      .o_rid        (o_rid),
      .o_rdata      (o_rdata),
      .o_rresp      (o_rresp),
      .o_rlast      (o_rlast),
      .o_rerr_ev    (o_rerr_ev)
  );

  // aw held until taken
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_awvalid && !o_awready |=> i_awvalid && $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awuser}
  ));

  // allocation offer held until taken
  a_alloc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && s1_vld_r && !i_alloc_ready |=> s1_vld_r && $stable(
      {o_alloc_seg, s1_beats_r}
  ));

  // chain field within the configured chains
  a_alloc_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid |-> int'(o_alloc_seg.chain) < NCHAIN);

endmodule
