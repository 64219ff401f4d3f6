module bnt_iocb_cov
  import bnt_pkg::*;
#(
    parameter int NTRK = NUM_TRK,
    parameter int NCHAIN = NUM_CHAIN,
    localparam int TW = $clog2(NTRK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // device port
    input logic               i_awvalid,
    input logic               i_awready,
    input logic [   ID_W-1:0] i_awid,
    input logic [ ADDR_W-1:0] i_awaddr,
    input logic [  LEN_W-1:0] i_awlen,
    input logic [        2:0] i_awsize,
    input logic [        1:0] i_awburst,
    input logic               i_wvalid,
    input logic               i_wready,
    input logic               i_wlast,
    input logic [WUSER_W-1:0] i_wuser,
    input logic               i_arvalid,
    input logic               i_arready,
    input logic [   ID_W-1:0] i_arid,
    input logic [        1:0] i_arburst,
    input logic               i_rvalid,
    input logic               i_rready,
    input logic [        1:0] i_rresp,
    input logic               i_bvalid,
    input logic               i_bready,
    input logic [        1:0] i_bresp,

    // apb
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [ 3:0] i_pstrb,
    input logic        i_pready,
    input logic [31:0] i_prdata,
    input logic        i_pslverr,
    input logic        i_irq,

    // host port
    input logic                   i_hp_snp_valid,
    input logic                   i_hp_snp_ready,
    input logic    [ LADDR_W-1:0] i_hp_snp_addr,
    input logic                   i_hp_sr_valid,
    input logic                   i_hp_sr_ready,
    input sr_op_e                 i_hp_sr_op,
    input logic                   i_hp_rsp_valid,
    input logic                   i_hp_rsp_ready,
    input logic    [HP_TAG_W-1:0] i_hp_rsp_tag,
    input logic                   i_hp_rd_valid,
    input logic                   i_hp_rd_ready,
    input rdd_op_e                i_hp_rd_op,
    input logic    [HP_TAG_W-1:0] i_hp_rd_tag,
    input logic                   i_hp_rd_poison,
    input logic                   i_hp_wd_valid,
    input logic                   i_hp_wd_ready,
    input logic                   i_hp_wd_poison,

    // tracker state
    input trk_t            i_trk   [NTRK],
    input logic [NTRK-1:0] i_cready,
    input logic [NTRK-1:0] i_head,

    // events between the units
    input logic                   i_alloc_done,
    input seg_t                   i_alloc_seg,
    input logic                   i_wseg_done,
    input logic    [      TW-1:0] i_wseg_idx,
    input logic                   i_issue_valid,
    input req_op_e                i_issue_op,
    input logic                   i_beonly_valid,
    input logic                   i_loss_valid,
    input logic                   i_commit_valid,
    input logic    [      TW-1:0] i_commit_idx,
    input logic                   i_wslot_take,
    input logic                   i_oslot_take,
    input logic                   i_rslot_take,
    input logic                   i_rel_valid,
    input logic    [  SLOT_W-1:0] i_rel_slot,
    input logic                   i_rel_old_vld,
    input logic                   i_rfree_valid,
    input logic                   i_pin_valid,
    input logic    [  SLOT_W-1:0] i_pin_slot,
    input logic                   i_unpin_valid,
    input logic    [  SLOT_W-1:0] i_unpin_slot,
    input logic                   i_rbuf_req,
    input logic                   i_rbuf_gnt,
    input logic                   i_rd_home_ev,
    input logic                   i_rd_buf_ev,
    input logic    [ NUM_CNT-1:0] i_cnt_ev,
    input logic    [ NUM_IRQ-1:0] i_irq_ev,
    input logic    [NUM_PERR-1:0] i_perr
);

  localparam int CQ_W = TW + 1;
  localparam int FREE_W = $clog2(NUM_SLOT + 1) + 1;
  localparam int AGE_W = 8;
  localparam int SNP_Q = 16;
  localparam int SNP_QW = $clog2(SNP_Q);

  // tracker states a snoop or a reset can meet
  typedef enum logic [2:0] {
    ST_NONE      = 3'd0,
    ST_IDLE      = 3'd1,
    ST_REQUESTED = 3'd2,
    ST_OWNED     = 3'd3,
    ST_UPGRADING = 3'd4,
    ST_OLD_DATA  = 3'd5,
    ST_COMMITTED = 3'd6,
    ST_POSTED    = 3'd7
  } state_e;

  typedef enum logic [1:0] {
    GNT_NONE    = 2'd0,
    GNT_OWN     = 2'd1,
    GNT_DATA    = 2'd2,
    GNT_STARVED = 2'd3
  } grant_e;

  typedef enum logic [1:0] {
    SRC_STARVED = 2'd0,
    SRC_CUT     = 2'd1,
    SRC_HEAD    = 2'd2,
    SRC_RELAXED = 2'd3
  } source_e;

  typedef enum logic [1:0] {
    BEAT_SINGLE = 2'd0,
    BEAT_FIRST  = 2'd1,
    BEAT_MIDDLE = 2'd2,
    BEAT_LAST   = 2'd3
  } beat_e;

  typedef enum logic [3:0] {
    REG_K_ID          = 4'd0,
    REG_K_PARAM0      = 4'd1,
    REG_K_PARAM1      = 4'd2,
    REG_K_CTRL        = 4'd3,
    REG_K_IRQ_STATUS  = 4'd4,
    REG_K_IRQ_ENABLE  = 4'd5,
    REG_K_PERR_STATUS = 4'd6,
    REG_K_BASE_LO     = 4'd7,
    REG_K_BASE_HI     = 4'd8,
    REG_K_LIMIT_LO    = 4'd9,
    REG_K_LIMIT_HI    = 4'd10,
    REG_K_WIN_CTRL    = 4'd11,
    REG_K_CNT_LO      = 4'd12,
    REG_K_CNT_HI      = 4'd13,
    REG_K_UNMAPPED    = 4'd14
  } reg_kind_e;

  function automatic state_e state_of(trk_t t);
    if (!t.act) begin
      return ST_NONE;
    end else if (t.posted) begin
      return ST_POSTED;
    end else if (t.committed) begin
      return ST_COMMITTED;
    end else if (t.own == OWN_HELD && t.upg) begin
      return ST_UPGRADING;
    end else if (t.own == OWN_HELD && t.old_here) begin
      return ST_OLD_DATA;
    end else if (t.own == OWN_HELD) begin
      return ST_OWNED;
    end else if (t.own == OWN_PEND) begin
      return ST_REQUESTED;
    end
    return ST_IDLE;
  endfunction

  logic run_r;

  // the first reset meets random tracker state, so reset bins wait for a reset after a run
  logic ran_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && run_r) begin
      ran_r <= 1'b1;
    end
  end

  // snoop state in the decision cycle, answer at the response handshake
  logic                 snp_fire;
  logic                 sr_fire;
  logic                 rsp_fire;
  logic                 rdd_fire;
  logic                 dec_r;
  logic   [LADDR_W-1:0] dec_addr_r;
  grant_e               dec_grant_r;
  grant_e               snp_grant;
  state_e               dec_state;
  logic                 dec_waiter;
  state_e               q_state     [SNP_Q];
  logic                 q_waiter    [SNP_Q];
  grant_e               q_grant     [SNP_Q];
  logic   [ SNP_QW-1:0] q_wr_r;
  logic   [ SNP_QW-1:0] q_rd_r;

  assign snp_fire = i_hp_snp_valid && i_hp_snp_ready;
  assign sr_fire  = i_hp_sr_valid && i_hp_sr_ready;
  assign rsp_fire = i_hp_rsp_valid && i_hp_rsp_ready;
  assign rdd_fire = i_hp_rd_valid && i_hp_rd_ready && i_hp_rd_op == RDD_GRANT_D;

  // a grant of the snooped line in the snoop's handshake cycle
  always_comb begin
    snp_grant = GNT_NONE;
    if (rsp_fire && i_trk[i_hp_rsp_tag[TW-1:0]].act &&
        i_trk[i_hp_rsp_tag[TW-1:0]].laddr == i_hp_snp_addr) begin
      snp_grant = i_trk[i_hp_rsp_tag[TW-1:0]].starved ? GNT_STARVED : GNT_OWN;
    end
    if (rdd_fire && i_trk[i_hp_rd_tag[TW-1:0]].act &&
        i_trk[i_hp_rd_tag[TW-1:0]].laddr == i_hp_snp_addr) begin
      snp_grant = GNT_DATA;
    end
  end

  always_comb begin
    dec_state  = ST_NONE;
    dec_waiter = 1'b0;
    for (int i = 0; i < NTRK; i++) begin
      if (i_trk[i].act && i_trk[i].laddr == dec_addr_r) begin
        if (i_trk[i].wait_pred) begin
          dec_waiter = 1'b1;
        end else begin
          dec_state = state_of(i_trk[i]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_r  <= 1'b0;
      q_wr_r <= '0;
      q_rd_r <= '0;
    end else begin
      dec_r <= snp_fire;
      if (dec_r) begin
        q_wr_r <= q_wr_r + 1'b1;
      end
      if (sr_fire) begin
        q_rd_r <= q_rd_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    dec_addr_r  <= i_hp_snp_addr;
    dec_grant_r <= snp_grant;
    if (dec_r) begin
      q_state[q_wr_r]  <= dec_state;
      q_waiter[q_wr_r] <= dec_waiter;
      q_grant[q_wr_r]  <= dec_grant_r;
    end
  end

  covergroup cg_snoop with function sample (sr_op_e op, state_e state, logic waiter, grant_e grant);
    option.per_instance = 0;
    cp_answer_state: coverpoint {
      op, state
    } {
      bins miss_no_tracker = {{SR_MISS, ST_NONE}};
      bins miss_idle = {{SR_MISS, ST_IDLE}};
      bins miss_requested = {{SR_MISS, ST_REQUESTED}};
      bins miss_posted = {{SR_MISS, ST_POSTED}};
      bins inv_owned = {{SR_INV, ST_OWNED}};
      bins inv_upgrading = {{SR_INV, ST_UPGRADING}};
      bins inv_data_old_data = {{SR_INV_DATA, ST_OLD_DATA}};
      bins wb_pend_committed = {{SR_WB_PEND, ST_COMMITTED}};
    }
    cp_answer_waiter: coverpoint op iff (waiter) {
      bins miss = {SR_MISS};
      bins inv = {SR_INV};
      bins inv_data = {SR_INV_DATA};
      bins wb_pend = {SR_WB_PEND};
    }
    cp_grant_cycle: coverpoint {
      grant, op
    } {
      bins grant_inv = {{GNT_OWN, SR_INV}};
      bins grant_d_inv_data = {{GNT_DATA, SR_INV_DATA}};
      bins starved_grant_wb_pend = {{GNT_STARVED, SR_WB_PEND}};
    }
  endgroup

  cg_snoop snoop_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && sr_fire) begin
      snoop_cg.sample(i_hp_sr_op, q_state[q_rd_r], q_waiter[q_rd_r], q_grant[q_rd_r]);
    end
  end

  // commits
  source_e            commit_source;
  trk_t               commit_trk;
  logic    [CQ_W-1:0] cq_used;
  logic               ready_head;

  assign commit_trk = i_trk[i_commit_idx];

  always_comb begin
    if (commit_trk.starved) begin
      commit_source = SRC_STARVED;
    end else if (i_wseg_done && i_wseg_idx == i_commit_idx) begin
      commit_source = SRC_CUT;
    end else if (commit_trk.relaxed && !i_head[i_commit_idx]) begin
      commit_source = SRC_RELAXED;
    end else begin
      commit_source = SRC_HEAD;
    end
  end

  // committed lines not yet posted fill the commit queue
  always_comb begin
    cq_used = '0;
    for (int i = 0; i < NTRK; i++) begin
      cq_used = cq_used + CQ_W'(i_trk[i].act && i_trk[i].committed && !i_trk[i].posted);
    end
  end

  assign ready_head = |(i_cready & i_head);

  covergroup cg_commit with function sample (
      source_e source, logic [1:0] losses, logic [CHAIN_W-1:0] chain
  );
    option.per_instance = 0;
    cp_source: coverpoint source {
      bins starved_grant = {SRC_STARVED};
      bins cut_through = {SRC_CUT};
      bins strict_head = {SRC_HEAD};
      bins relaxed_line = {SRC_RELAXED};
    }
    cp_losses: coverpoint losses {bins none = {0}; bins one = {1}; bins two_starved = {2};}
    cp_chain: coverpoint chain {bins chain[] = {[0 : NCHAIN - 1]};}
    x_chain_losses: cross cp_chain, cp_losses;
  endgroup

  covergroup cg_queue with function sample (logic [CQ_W-1:0] used, logic ready);
    option.per_instance = 0;
    cp_used: coverpoint used {bins empty = {0}; bins full = {CQ_DEPTH};}
    cp_full_ready: coverpoint ready iff (used == CQ_W'(CQ_DEPTH)) {bins ready_head_waits = {1};}
  endgroup

  cg_commit commit_cg = new();
  cg_queue  queue_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && run_r) begin
      queue_cg.sample(cq_used, ready_head);
      if (i_commit_valid) begin
        commit_cg.sample(commit_source, commit_trk.losses, commit_trk.chain);
      end
    end
  end

  // write bursts at the AW handshake
  logic              aw_fire;
  logic [ADDR_W-1:0] aw_start;
  logic [ADDR_W-1:0] aw_end;
  logic [       1:0] aw_align;
  logic              aw_cross;
  logic              aw_first_part;
  logic              aw_last_part;

  assign aw_fire = i_awvalid && i_awready;
  assign aw_start = i_awaddr & ~((ADDR_W'(1) << i_awsize) - 1'b1);
  assign aw_end = aw_start + ((ADDR_W'(i_awlen) + 1'b1) << i_awsize) - 1'b1;
  assign aw_cross = aw_start[ADDR_W-1:12] != aw_end[ADDR_W-1:12];
  assign aw_first_part = i_awaddr[OFFS_W-1:0] != '0;
  assign aw_last_part = aw_end[OFFS_W-1:0] != '1;

  // line aligned, size aligned within the line, or not size aligned
  always_comb begin
    if (i_awaddr[OFFS_W-1:0] == '0) begin
      aw_align = 2'd0;
    end else if (i_awaddr == aw_start) begin
      aw_align = 2'd1;
    end else begin
      aw_align = 2'd2;
    end
  end

  covergroup cg_burst with function sample (
      logic [1:0] burst,
      logic [2:0] size,
      logic [1:0] align,
      logic cross_4k,
      logic first_part,
      logic last_part
  );
    option.per_instance = 0;
    cp_type: coverpoint burst {
      bins fixed = {BURST_FIXED}; bins incr = {BURST_INCR}; bins wrap = {BURST_WRAP};
    }
    cp_size: coverpoint size {bins size[] = {[0 : 6]};}
    x_type_size: cross cp_type, cp_size;
    cp_type_align: coverpoint {
      burst, align
    } {
      bins fixed_line = {{BURST_FIXED, 2'd0}};
      bins fixed_size = {{BURST_FIXED, 2'd1}};
      bins fixed_unaligned = {{BURST_FIXED, 2'd2}};
      bins incr_line = {{BURST_INCR, 2'd0}};
      bins incr_size = {{BURST_INCR, 2'd1}};
      bins incr_unaligned = {{BURST_INCR, 2'd2}};
      bins wrap_line = {{BURST_WRAP, 2'd0}};
      bins wrap_size = {{BURST_WRAP, 2'd1}};
    }
    cp_incr_size: coverpoint size iff (burst == BURST_INCR) {bins size[] = {[0 : 6]};}
    cp_incr_align: coverpoint align iff (burst == BURST_INCR) {
      bins line = {0}; bins size = {1}; bins unaligned = {2};
    }
    cp_incr_cross: coverpoint cross_4k iff (burst == BURST_INCR) {
      bins within_page = {0}; bins crossing = {1};
    }
    cp_incr_first: coverpoint first_part iff (burst == BURST_INCR) {
      bins whole = {0}; bins partial = {1};
    }
    cp_incr_last: coverpoint last_part iff (burst == BURST_INCR) {
      bins whole = {0}; bins partial = {1};
    }
    x_size_cross: cross cp_incr_size, cp_incr_cross;
    x_align_cross: cross cp_incr_align, cp_incr_cross;
    x_cross_ends: cross cp_incr_cross, cp_incr_first, cp_incr_last;
  endgroup

  cg_burst burst_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && aw_fire) begin
      burst_cg.sample(i_awburst, i_awsize, aw_align, aw_cross, aw_first_part, aw_last_part);
    end
  end

  // poison by beat position
  logic  w_fire;
  logic  w_mid_r;
  beat_e w_pos;

  assign w_fire = i_wvalid && i_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_mid_r <= 1'b0;
    end else if (w_fire) begin
      w_mid_r <= !i_wlast;
    end
  end

  always_comb begin
    if (!w_mid_r) begin
      w_pos = i_wlast ? BEAT_SINGLE : BEAT_FIRST;
    end else begin
      w_pos = i_wlast ? BEAT_LAST : BEAT_MIDDLE;
    end
  end

  covergroup cg_poison with function sample (beat_e pos);
    option.per_instance = 0;
    cp_beat: coverpoint pos {
      bins single = {BEAT_SINGLE};
      bins first = {BEAT_FIRST};
      bins middle = {BEAT_MIDDLE};
      bins last = {BEAT_LAST};
    }
  endgroup

  cg_poison poison_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && w_fire && i_wuser[0]) begin
      poison_cg.sample(w_pos);
    end
  end

  // read sources, and a read held behind a write of its ID
  logic               ar_fire;
  logic               ar_held;
  logic [   ID_W-1:0] burst_id    [NUM_BURST];
  logic [   ID_W-1:0] aw_ids      [NUM_BURST];
  logic [BURST_W-1:0] aw_wr_r;
  logic [BURST_W-1:0] aw_rd_r;
  logic [  BURST_W:0] aw_open_r   [   NUM_ID];
  logic               split_done;
  logic [  AGE_W-1:0] rbuf_wait_r;

  assign ar_fire = i_arvalid && i_arready;
  assign split_done = i_alloc_done && i_alloc_seg.last;

  // segments follow AW order, so the burst being split is the oldest AW not yet split
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wr_r <= '0;
      aw_rd_r <= '0;
      for (int i = 0; i < NUM_ID; i++) begin
        aw_open_r[i] <= '0;
      end
    end else begin
      if (aw_fire) begin
        aw_wr_r <= aw_wr_r + 1'b1;
      end
      if (split_done) begin
        aw_rd_r <= aw_rd_r + 1'b1;
      end
      for (int i = 0; i < NUM_ID; i++) begin
        aw_open_r[i] <= aw_open_r[i] + (BURST_W + 1)'(aw_fire && i_awid == ID_W'(i)) -
            (BURST_W + 1)'(split_done && aw_ids[aw_rd_r] == ID_W'(i));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_ids[aw_wr_r] <= i_awid;
    end
    if (i_alloc_done) begin
      burst_id[i_alloc_seg.burst] <= aw_ids[aw_rd_r];
    end
  end

  always_comb begin
    ar_held = (aw_fire && i_awid == i_arid) || aw_open_r[i_arid] != '0;
    for (int i = 0; i < NTRK; i++) begin
      if (i_trk[i].act && !i_trk[i].committed && burst_id[i_trk[i].burst] == i_arid) begin
        ar_held = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_rbuf_req || i_rbuf_gnt) begin
      rbuf_wait_r <= '0;
    end else if (rbuf_wait_r != '1) begin
      rbuf_wait_r <= rbuf_wait_r + 1'b1;
    end
  end

  covergroup cg_read with function sample (
      logic held,
      logic from_buffer,
      logic from_home,
      logic buffer_grant,
      logic [AGE_W-1:0] wait_cycles,
      logic rresp_err
  );
    option.per_instance = 0;
    cp_held: coverpoint held {bins behind_same_id_write = {1};}
    cp_buffer: coverpoint from_buffer {bins from_buffer = {1};}
    cp_home: coverpoint from_home {bins from_home = {1};}
    cp_aged: coverpoint wait_cycles iff (buffer_grant) {
      bins at_once = {0};
      bins waited = {[1 : AGE_LIMIT - 1]};
      bins aged = {[AGE_LIMIT : (1 << AGE_W) - 1]};
    }
    cp_rresp: coverpoint rresp_err {bins slverr = {1};}
  endgroup

  cg_read read_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && run_r) begin
      read_cg.sample(ar_fire && ar_held, i_rd_buf_ev, i_rd_home_ev, i_rbuf_req && i_rbuf_gnt,
                     rbuf_wait_r, i_rvalid && i_rready && i_rresp == RESP_SLVERR);
    end
  end

  // slot pool, counted from the takes and returns. A data slot that a read has pinned stays
  // out of the pool at its tracker's release (kept) and returns at the unpin.
  logic [  FREE_W-1:0] free_r;
  logic                old_wait;
  logic [NUM_SLOT-1:0] pinned_r;
  logic [NUM_SLOT-1:0] kept_r;
  logic                rel_kept;
  logic                rel_ret;
  logic                unpin_ret;

  assign rel_kept = i_rel_valid && pinned_r[i_rel_slot] &&
      !(i_unpin_valid && i_unpin_slot == i_rel_slot);
  assign rel_ret = i_rel_valid && !rel_kept;
  assign unpin_ret = i_unpin_valid && kept_r[i_unpin_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r   <= FREE_W'(NUM_SLOT);
      pinned_r <= '0;
      kept_r   <= '0;
    end else begin
      free_r <= free_r + FREE_W'(rel_ret) + FREE_W'(i_rel_valid && i_rel_old_vld) +
          FREE_W'(i_rfree_valid) + FREE_W'(unpin_ret) - FREE_W'(i_wslot_take) -
          FREE_W'(i_oslot_take) - FREE_W'(i_rslot_take);
      if (i_unpin_valid) begin
        pinned_r[i_unpin_slot] <= 1'b0;
        kept_r[i_unpin_slot]   <= 1'b0;
      end
      if (i_pin_valid) begin
        pinned_r[i_pin_slot] <= 1'b1;
      end
      if (rel_kept) begin
        kept_r[i_rel_slot] <= 1'b1;
      end
    end
  end

  covergroup cg_pool with function sample (logic [FREE_W-1:0] free, logic beonly);
    option.per_instance = 0;
    cp_free: coverpoint free {bins reserve_left = {[6 : OLD_SLOT_RESERVE]}; bins empty = {[0 : 5]};}
    cp_old_reserve: coverpoint beonly {bins exhausted = {1};}
  endgroup

  cg_pool pool_cg = new();

  // a tracker released while a read holds its slot, and the slot's return at the unpin
  covergroup cg_pin with function sample (logic kept, logic returned);
    option.per_instance = 0;
    cp_release_kept: coverpoint kept {bins kept = {1};}
    cp_unpin_return: coverpoint returned {bins returned = {1};}
  endgroup

  cg_pin pin_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && run_r) begin
      pool_cg.sample(free_r, i_beonly_valid);
      pin_cg.sample(rel_kept, unpin_ret);
    end
  end

  // registers and counters
  logic             apb_fire;
  reg_kind_e        reg_kind;
  logic      [11:0] reg_word;

  assign apb_fire = i_psel && i_penable && i_pready;
  assign reg_word = {i_paddr[11:2], 2'b00};

  always_comb begin
    reg_kind = REG_K_UNMAPPED;
    if (reg_word == REG_ID) begin
      reg_kind = REG_K_ID;
    end else if (reg_word == REG_PARAM0) begin
      reg_kind = REG_K_PARAM0;
    end else if (reg_word == REG_PARAM1) begin
      reg_kind = REG_K_PARAM1;
    end else if (reg_word == REG_CTRL) begin
      reg_kind = REG_K_CTRL;
    end else if (reg_word == REG_IRQ_STATUS) begin
      reg_kind = REG_K_IRQ_STATUS;
    end else if (reg_word == 12'h024) begin
      reg_kind = REG_K_IRQ_ENABLE;
    end else if (reg_word == REG_PERR_STATUS) begin
      reg_kind = REG_K_PERR_STATUS;
    end else if (reg_word >= REG_WIN_BASE && reg_word < REG_WIN_BASE + 12'(NUM_WIN * WIN_STRIDE)) begin
      case (reg_word[4:0])
        5'h00:   reg_kind = REG_K_BASE_LO;
        5'h04:   reg_kind = REG_K_BASE_HI;
        5'h08:   reg_kind = REG_K_LIMIT_LO;
        5'h0c:   reg_kind = REG_K_LIMIT_HI;
        5'h10:   reg_kind = REG_K_WIN_CTRL;
        default: reg_kind = REG_K_UNMAPPED;
      endcase
    end else if (reg_word >= REG_CNT_BASE && reg_word < REG_CNT_BASE + 12'(NUM_CNT * CNT_STRIDE)) begin
      reg_kind = reg_word[2] ? REG_K_CNT_HI : REG_K_CNT_LO;
    end
  end

  covergroup cg_access with function sample (reg_kind_e kind, logic write, logic slverr);
    option.per_instance = 0;
    cp_kind: coverpoint kind {
      bins id = {REG_K_ID};
      bins param0 = {REG_K_PARAM0};
      bins param1 = {REG_K_PARAM1};
      bins ctrl = {REG_K_CTRL};
      bins irq_status = {REG_K_IRQ_STATUS};
      bins irq_enable = {REG_K_IRQ_ENABLE};
      bins perr_status = {REG_K_PERR_STATUS};
      bins win_base_lo = {REG_K_BASE_LO};
      bins win_base_hi = {REG_K_BASE_HI};
      bins win_limit_lo = {REG_K_LIMIT_LO};
      bins win_limit_hi = {REG_K_LIMIT_HI};
      bins win_ctrl = {REG_K_WIN_CTRL};
      bins cnt_lo = {REG_K_CNT_LO};
      bins cnt_hi = {REG_K_CNT_HI};
      bins unmapped = {REG_K_UNMAPPED};
    }
    cp_dir: coverpoint write {bins read = {0}; bins write = {1};}
    x_kind_dir: cross cp_kind, cp_dir;
    cp_slverr: coverpoint slverr {bins slverr = {1};}
  endgroup

  covergroup cg_window with function sample (logic [2:0] window);
    option.per_instance = 0;
    cp_window: coverpoint window {bins window[] = {[0 : NUM_WIN - 1]};}
  endgroup

  covergroup cg_counter_read with function sample (logic [3:0] counter);
    option.per_instance = 0;
    cp_counter: coverpoint counter {bins counted_and_read[] = {[0 : NUM_CNT - 1]};}
  endgroup

  covergroup cg_control with function sample (
      logic count_clear, logic irq_clear, logic perr_clear, logic irq
  );
    option.per_instance = 0;
    cp_count_clear: coverpoint count_clear {bins cnt_clr = {1};}
    cp_irq_clear: coverpoint irq_clear {bins irq_status_w1c = {1};}
    cp_perr_clear: coverpoint perr_clear {bins perr_status_w1c = {1};}
    cp_irq: coverpoint irq {bins irq_raised = {1};}
  endgroup

  covergroup cg_event with function sample (logic [NUM_CNT+NUM_IRQ+NUM_PERR-1:0] events);
    option.per_instance = 0;
    cp_commit: coverpoint events[CNT_COMMIT] {bins counted = {1};}
    cp_stash: coverpoint events[CNT_STASH] {bins counted = {1};}
    cp_berr: coverpoint events[CNT_BERR] {bins counted = {1};}
    cp_rerr: coverpoint events[CNT_RERR] {bins counted = {1};}
    cp_poison: coverpoint events[CNT_POISON] {bins counted = {1};}
    cp_snoop: coverpoint events[CNT_SNOOP] {bins counted = {1};}
    cp_snp_hit: coverpoint events[CNT_SNP_HIT] {bins counted = {1};}
    cp_loss: coverpoint events[CNT_LOSS] {bins counted = {1};}
    cp_starve: coverpoint events[CNT_STARVE] {bins counted = {1};}
    cp_rd_home: coverpoint events[CNT_RD_HOME] {bins counted = {1};}
    cp_rd_buf: coverpoint events[CNT_RD_BUF] {bins counted = {1};}
    cp_perr: coverpoint events[CNT_PERR] {bins counted = {1};}
    cp_irq_perr: coverpoint events[NUM_CNT+IRQ_PERR] {bins raised = {1};}
    cp_irq_berr: coverpoint events[NUM_CNT+IRQ_BERR] {bins raised = {1};}
    cp_irq_rerr: coverpoint events[NUM_CNT+IRQ_RERR] {bins raised = {1};}
    cp_irq_poison: coverpoint events[NUM_CNT+IRQ_POISON] {bins raised = {1};}
    cp_irq_starve: coverpoint events[NUM_CNT+IRQ_STARVE] {bins raised = {1};}
    cp_perr_grant: coverpoint events[NUM_CNT+NUM_IRQ+PERR_GRANT] {bins dropped = {1};}
    cp_perr_grant_d: coverpoint events[NUM_CNT+NUM_IRQ+PERR_GRANT_D] {bins dropped = {1};}
    cp_perr_rd_data: coverpoint events[NUM_CNT+NUM_IRQ+PERR_RD_DATA] {bins dropped = {1};}
  endgroup

  cg_access       access_cg = new();
  cg_window       window_cg = new();
  cg_counter_read counter_cg = new();
  cg_control      control_cg = new();
  cg_event        event_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n && run_r) begin
      event_cg.sample({i_perr, i_irq_ev, i_cnt_ev});
      control_cg.sample(apb_fire && i_pwrite && reg_kind == REG_K_CTRL && i_pstrb[0] && i_pwdata[1],
                        apb_fire && i_pwrite && reg_kind == REG_K_IRQ_STATUS && i_pstrb[0] &&
                            i_pwdata[NUM_IRQ-1:0] != '0,
                        apb_fire && i_pwrite && reg_kind == REG_K_PERR_STATUS && i_pstrb[0] &&
                            i_pwdata[NUM_PERR-1:0] != '0,
                        i_irq);
      if (apb_fire) begin
        access_cg.sample(reg_kind, i_pwrite, i_pslverr);
        if (reg_kind inside {REG_K_BASE_LO, REG_K_BASE_HI, REG_K_LIMIT_LO, REG_K_LIMIT_HI,
                             REG_K_WIN_CTRL}) begin
          window_cg.sample(reg_word[7:5]);
        end
        if (reg_kind == REG_K_CNT_LO && !i_pwrite && i_prdata != '0) begin
          counter_cg.sample(reg_word[6:3]);
        end
      end
    end
  end

  // reset in every tracker state
  logic [7:0] state_seen;
  logic       wait_seen;

  always_comb begin
    state_seen = '0;
    wait_seen  = 1'b0;
    for (int i = 0; i < NTRK; i++) begin
      state_seen[state_of(i_trk[i])] = 1'b1;
      wait_seen = wait_seen || (i_trk[i].act && i_trk[i].wait_pred);
    end
  end

  covergroup cg_reset with function sample (logic [7:0] states, logic waiting);
    option.per_instance = 0;
    cp_idle: coverpoint states[ST_IDLE] {bins present = {1};}
    cp_requested: coverpoint states[ST_REQUESTED] {bins present = {1};}
    cp_owned: coverpoint states[ST_OWNED] {bins present = {1};}
    cp_upgrading: coverpoint states[ST_UPGRADING] {bins present = {1};}
    cp_old_data: coverpoint states[ST_OLD_DATA] {bins present = {1};}
    cp_committed: coverpoint states[ST_COMMITTED] {bins present = {1};}
    cp_posted: coverpoint states[ST_POSTED] {bins present = {1};}
    cp_waiting: coverpoint waiting {bins present = {1};}
    cp_empty: coverpoint (states == 8'b0000_0001) {bins no_tracker = {1};}
  endgroup

  cg_reset reset_cg = new();

  always_ff @(posedge i_clk) begin
    if (i_rst_n === 1'b0 && run_r === 1'b1 && ran_r === 1'b1) begin
      reset_cg.sample(state_seen, wait_seen);
    end
  end

  logic unused;
  assign unused = ^{i_issue_valid, i_issue_op, i_loss_valid, i_hp_rd_poison, i_hp_wd_valid,
                    i_hp_wd_ready, i_hp_wd_poison, i_bvalid, i_bready, i_bresp, i_arburst};

  // the counts behind the pool and queue bins stay within their sizes
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r <= FREE_W'(NUM_SLOT));

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cq_used <= CQ_W'(CQ_DEPTH));

endmodule
