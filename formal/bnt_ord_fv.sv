module bnt_ord_fv
  import bnt_pkg::*;
#(
    parameter int NTRK = 4,
    parameter int NCHAIN = 2,
    parameter int CQD = CQ_DEPTH,
    parameter bit PROGRESS = 1'b0,
    localparam int TW = $clog2(NTRK),
    localparam int CW = $clog2(NCHAIN)
) (
    input logic i_clk,
    input logic i_rst_n,

    input trk_t            i_trk          [NTRK],
    input logic [NTRK-1:0] i_cready,
    input logic            i_alloc_done,
    input logic [  TW-1:0] i_alloc_idx,
    input logic [  CW-1:0] i_alloc_chain,
    input logic            i_alloc_relaxed,
    input logic [NTRK-1:0] i_snp_blk,
    input logic            i_grant_valid,
    input logic [  TW-1:0] i_grant_idx,
    input logic            i_starve_take,
    input logic [  TW-1:0] i_take_idx,

    input logic              i_wseg_done,
    input logic [    TW-1:0] i_wseg_idx,
    input logic [STRB_W-1:0] i_wseg_mask,
    input logic              i_wseg_poison,
    input logic [DATA_W-1:0] i_wseg_data,

    input logic              i_cbuf_gnt,
    input logic [DATA_W-1:0] i_buf_rdata,
    input logic [STRB_W-1:0] i_buf_rmask,
    input logic              i_hp_wd_ready
);

  logic                o_starve_ok;
  logic                o_starve_commit;
  logic [      TW-1:0] o_starve_idx;
  logic [    NTRK-1:0] o_head;
  logic [    NTRK-1:0] o_unlink;
  logic                o_commit_valid;
  logic [      TW-1:0] o_commit_idx;
  logic                o_post_valid;
  logic [      TW-1:0] o_post_idx;

  /* verilator lint_off UNUSEDSIGNAL */
  // write-data fields are not part of the properties
  logic [ BURST_W-1:0] commit_burst;
  logic [ BURST_W-1:0] post_burst;
  logic                cbuf_req;
  logic [  SLOT_W-1:0] cbuf_slot;
  logic                wd_valid;
  logic                wd_op;
  logic [HP_TAG_W-1:0] wd_tag;
  logic [ LADDR_W-1:0] wd_addr;
  logic [  STRB_W-1:0] wd_be;
  logic [  CORE_W-1:0] wd_core;
  logic                wd_poison;
  logic [  DATA_W-1:0] wd_data;
  logic                stash_ev;
  logic                poison_ev;
  /* verilator lint_on UNUSEDSIGNAL */

  // reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  // the proof starts from this initial value, which marks its first cycle
  logic                init_r = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  bnt_fv_assume u_as_init_reset (.i_ok(!init_r || !i_rst_n));

  bnt_ord #(
      .NTRK  (NTRK),
      .NCHAIN(NCHAIN),
      .CQD   (CQD)
  ) u_ord (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_trk          (i_trk),
      .i_cready       (i_cready),
      .i_alloc_done   (i_alloc_done),
      .i_alloc_idx    (i_alloc_idx),
      .i_alloc_chain  (i_alloc_chain),
      .i_alloc_relaxed(i_alloc_relaxed),
      .i_snp_blk      (i_snp_blk),
      .i_grant_valid  (i_grant_valid),
      .i_grant_idx    (i_grant_idx),
      .i_starve_take  (i_starve_take),
      .o_starve_ok    (o_starve_ok),
      .o_starve_commit(o_starve_commit),
      .o_starve_idx   (o_starve_idx),
      .i_wseg_done    (i_wseg_done),
      .i_wseg_idx     (i_wseg_idx),
      .i_wseg_mask    (i_wseg_mask),
      .i_wseg_poison  (i_wseg_poison),
      .i_wseg_data    (i_wseg_data),
      .o_head         (o_head),
      .o_unlink       (o_unlink),
      .o_commit_valid (o_commit_valid),
      .o_commit_idx   (o_commit_idx),
      .o_commit_burst (commit_burst),
      .o_post_valid   (o_post_valid),
      .o_post_idx     (o_post_idx),
      .o_post_burst   (post_burst),
      .o_cbuf_req     (cbuf_req),
      .o_cbuf_slot    (cbuf_slot),
      .i_cbuf_gnt     (i_cbuf_gnt),
      .i_buf_rdata    (i_buf_rdata),
      .i_buf_rmask    (i_buf_rmask),
      .o_hp_wd_valid  (wd_valid),
      .i_hp_wd_ready  (i_hp_wd_ready),
      .o_hp_wd_op     (wd_op),
      .o_hp_wd_tag    (wd_tag),
      .o_hp_wd_addr   (wd_addr),
      .o_hp_wd_be     (wd_be),
      .o_hp_wd_core   (wd_core),
      .o_hp_wd_poison (wd_poison),
      .o_hp_wd_data   (wd_data),
      .o_stash_ev     (stash_ev),
      .o_poison_ev    (poison_ev)
  );

  bnt_ord_props #(
      .NTRK    (NTRK),
      .NCHAIN  (NCHAIN),
      .CQD     (CQD),
      .PROGRESS(PROGRESS)
  ) u_props (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_trk          (i_trk),
      .i_cready       (i_cready),
      .i_alloc_done   (i_alloc_done),
      .i_alloc_idx    (i_alloc_idx),
      .i_alloc_chain  (i_alloc_chain),
      .i_alloc_relaxed(i_alloc_relaxed),
      .i_snp_blk      (i_snp_blk),
      .i_grant_valid  (i_grant_valid),
      .i_grant_idx    (i_grant_idx),
      .i_starve_take  (i_starve_take),
      .o_starve_ok    (o_starve_ok),
      .o_starve_commit(o_starve_commit),
      .o_starve_idx   (o_starve_idx),
      .i_take_idx     (i_take_idx),
      .i_wseg_done    (i_wseg_done),
      .i_wseg_idx     (i_wseg_idx),
      .i_wseg_mask    (i_wseg_mask),
      .o_head         (o_head),
      .o_unlink       (o_unlink),
      .o_commit_valid (o_commit_valid),
      .o_commit_idx   (o_commit_idx),
      .o_post_valid   (o_post_valid),
      .o_post_idx     (o_post_idx),
      .o_cbuf_req     (cbuf_req),
      .i_cbuf_gnt     (i_cbuf_gnt),
      .i_hp_wd_ready  (i_hp_wd_ready)
  );

  // one commit source and one chain head a cycle
  bnt_fv_assert u_f_commit_one (
      .i_ok(!i_rst_n || (($countones(
          {u_ord.starve_sel, u_ord.cut_sel, u_ord.strict_sel, u_ord.rlx_sel}
      ) <= 1) && ($countones(
          u_ord.take
      ) <= 1)))
  );

  // the commit queue and the skid entries never take a line while full
  bnt_fv_assert u_f_queue_room (
      .i_ok(!i_rst_n || !u_ord.u_cq.u_queue.i_in_valid || u_ord.u_cq.u_queue.o_in_ready)
  );
  bnt_fv_assert u_f_skid_room (
      .i_ok(!i_rst_n || !u_ord.u_cq.u_skid.i_in_valid || u_ord.u_cq.u_skid.o_in_ready)
  );

  // induction lemmas on the unit's own state, stated against the shadow in u_props

  localparam int QD = CQD;
  localparam int QPTR_W = (QD > 1) ? $clog2(QD) : 1;
  localparam int QCNT_W = $clog2(QD + 1);
  localparam int SKID_IDX_LSB = STRB_W + DATA_W;
  localparam int QUEUE_IDX_LSB = 2 * SLOT_W + 4;
  localparam int QUEUE_MERGED = 3;
  localparam int ENTRY_W = TW + 2 * SLOT_W + 4;
  localparam int POS_W = $clog2(NTRK + 1);

  logic [NTRK-1:0] listed;
  logic [NTRK-1:0] chain_list[NCHAIN];
  logic [NTRK-1:0] unposted;
  logic [POS_W-1:0] rank[NTRK];
  logic [POS_W-1:0] chain_rank[NTRK];
  logic [NTRK-1:0] pos_vld;
  logic [TW-1:0] pos_idx[NTRK];
  // cycles to the post, from the buffer reads still owed up to each line and its stage
  logic [7:0] pos_left[NTRK];
  logic [QCNT_W+2:0] stages;

  assign unposted = u_props.committed_r & ~u_props.posted_r;

  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      listed[i] = u_props.act[i] && !u_props.unlinked_r[i] && !o_unlink[i];
    end
    for (int c = 0; c < NCHAIN; c++) begin
      chain_list[c] = listed & u_props.in_chain[c];
    end
    for (int i = 0; i < NTRK; i++) begin
      rank[i] = POS_W'($countones(u_props.before_r[i] & unposted));
      chain_rank[i] = POS_W'($countones(u_props.older_r[i] & chain_list[u_props.chain_r[i]]));
    end
  end

  // lines in the write-data pipeline, oldest first
  always_comb begin
    int n;
    int reads;
    n = 0;
    reads = 0;
    pos_vld = '0;
    for (int p = 0; p < NTRK; p++) begin
      pos_idx[p]  = '0;
      pos_left[p] = '0;
    end
    if (u_ord.u_cq.out_vld_r) begin
      pos_vld[0] = 1'b1;
      pos_idx[0] = u_ord.u_cq.out_tag_r;
      n = 1;
    end
    for (int k = 0; k < 2; k++) begin
      if ((k < int'(u_ord.u_cq.u_skid.count_r)) && (n < NTRK)) begin
        pos_vld[n] = 1'b1;
        pos_idx[n] = u_ord.u_cq.u_skid.mem_r[u_ord.u_cq.u_skid.rptr_r^1'(k)][SKID_IDX_LSB+:TW];
        pos_left[n] = 8'(k + 1);
        n = n + 1;
      end
    end
    if (u_ord.u_cq.read_vld_r && (n < NTRK)) begin
      pos_vld[n] = 1'b1;
      pos_idx[n] = u_ord.u_cq.read_meta_r[TW-1:0];
      pos_left[n] = 8'(1);
      n = n + 1;
    end
    if (u_ord.u_cq.look_vld_r && (n < NTRK)) begin
      reads = (u_ord.u_cq.look_merged_r && !u_ord.u_cq.look_second_r) ? 2 : 1;
      pos_vld[n] = 1'b1;
      pos_idx[n] = u_ord.u_cq.look_idx_r;
      pos_left[n] = 8'(reads + 1);
      n = n + 1;
    end
    for (int k = 0; k < NTRK; k++) begin
      if ((k < int'(u_ord.u_cq.u_queue.count_r)) && (n < NTRK)) begin
        logic [ENTRY_W-1:0] entry;
        entry = u_ord.u_cq.u_queue.mem_r[QPTR_W'((int'(u_ord.u_cq.u_queue.rptr_r)+k)%QD)];
        reads = reads + (entry[QUEUE_MERGED] ? 2 : 1);
        pos_vld[n] = 1'b1;
        pos_idx[n] = entry[QUEUE_IDX_LSB+:TW];
        pos_left[n] = 8'(reads + 2);
        n = n + 1;
      end
    end
    if (u_ord.u_cq.ent_vld_r && (n < NTRK)) begin
      pos_vld[n] = 1'b1;
      pos_idx[n] = u_ord.u_cq.ent_idx_r;
      pos_left[n] = 8'(reads + 2 + 3);
      n = n + 1;
    end
  end

  assign stages = (QCNT_W + 3)'(u_ord.u_cq.out_vld_r) + (QCNT_W + 3)'(u_ord.u_cq.u_skid.count_r) +
      (QCNT_W + 3)'(u_ord.u_cq.read_vld_r) + (QCNT_W + 3)'(u_ord.u_cq.look_vld_r) +
      (QCNT_W + 3)'(u_ord.u_cq.u_queue.count_r) + (QCNT_W + 3)'(u_ord.u_cq.ent_vld_r);

  // queue and pipeline
  bnt_fv_assert u_inv_count (
      .i_ok(!i_rst_n || (32'(u_ord.u_cq.count_r) == 32'($countones(unposted))))
  );
  bnt_fv_assert u_inv_stages (.i_ok(!i_rst_n || (32'(stages) == 32'(u_ord.u_cq.count_r))));
  bnt_fv_assert u_inv_places (
      .i_ok(!i_rst_n || ((3'(u_ord.u_cq.out_vld_r) + 3'(u_ord.u_cq.u_skid.count_r) +
          3'(u_ord.u_cq.read_vld_r)) <= 3'd3) && (u_ord.u_cq.u_skid.count_r <= 2'd2) &&
          (!u_ord.u_cq.out_vld_r ? (u_ord.u_cq.u_skid.count_r == '0) : 1'b1))
  );
  // the two reads of a merged line and the hold register between them
  bnt_fv_assert u_inv_hold (
      .i_ok(!i_rst_n || ((!u_ord.u_cq.look_second_r || (u_ord.u_cq.look_vld_r &&
          u_ord.u_cq.look_merged_r && (u_ord.u_cq.hold_load_r || u_ord.u_cq.hold_vld_r))) &&
          (!u_ord.u_cq.hold_load_r || (u_ord.u_cq.look_second_r && !u_ord.u_cq.hold_vld_r)) &&
          (!u_ord.u_cq.hold_vld_r || u_ord.u_cq.look_second_r ||
          (u_ord.u_cq.read_vld_r && u_ord.u_cq.read_merged_r)) &&
          (!(u_ord.u_cq.read_vld_r && u_ord.u_cq.read_merged_r) || (u_ord.u_cq.hold_vld_r &&
          !u_ord.u_cq.look_second_r && !u_ord.u_cq.hold_load_r))))
  );
  bnt_fv_assert u_inv_skid_ptr (
      .i_ok(!i_rst_n || (u_ord.u_cq.u_skid.wptr_r ==
          (u_ord.u_cq.u_skid.rptr_r ^ u_ord.u_cq.u_skid.count_r[0])))
  );
  bnt_fv_assert u_inv_queue_ptr (
      .i_ok(!i_rst_n || ((u_ord.u_cq.u_queue.count_r <= QCNT_W'(QD)) &&
          (32'(u_ord.u_cq.u_queue.wptr_r) ==
          ((32'(u_ord.u_cq.u_queue.rptr_r) + 32'(u_ord.u_cq.u_queue.count_r)) % QD))))
  );
  bnt_fv_assert u_inv_resv (.i_ok(!i_rst_n || (32'(u_ord.resv_r) == 32'(u_props.resv_r))));
  bnt_fv_assert u_inv_used (
      .i_ok(!i_rst_n || (32'(u_ord.used_r) == (32'(u_ord.u_cq.count_r) + 32'(u_ord.resv_r))))
  );
  bnt_fv_assert u_inv_room (
      .i_ok(!i_rst_n || ((32'(u_ord.u_cq.count_r) + 32'(u_ord.resv_r)) <= CQD))
  );
  for (genvar p = 0; p < NTRK; p++) begin : g_pos
    bnt_fv_assert u_inv_pos (
        .i_ok(!i_rst_n || !pos_vld[p] || (unposted[pos_idx[p]] && (rank[pos_idx[p]] == POS_W'(p))))
    );
  end

  // commit order among lines not posted
  for (genvar i = 0; i < NTRK; i++) begin : g_before
    bnt_fv_assert u_inv_before_sub (
        .i_ok(!i_rst_n || (((u_props.before_r[i] & ~u_props.committed_r) == '0) &&
            !u_props.before_r[i][i] && (u_props.committed_r[i] || !u_props.posted_r[i])))
    );
    for (genvar j = 0; j < NTRK; j++) begin : g_pair
      if (i != j) begin : g_diff
        bnt_fv_assert u_inv_before_total (
            .i_ok(!i_rst_n || !unposted[i] || !unposted[j] ||
                (u_props.before_r[i][j] != u_props.before_r[j][i]))
        );
        for (genvar k = 0; k < NTRK; k++) begin : g_third
          if ((k != i) && (k != j)) begin : g_diff3
            bnt_fv_assert u_inv_before_trans (
                .i_ok(!i_rst_n || !unposted[i] || !unposted[j] || !unposted[k] ||
                    !u_props.before_r[i][j] || !u_props.before_r[j][k] ||
                    u_props.before_r[i][k])
            );
            bnt_fv_assert u_inv_older_trans (
                .i_ok(!i_rst_n || !listed[i] || !listed[j] || !listed[k] ||
                    !u_props.older_r[i][j] || !u_props.older_r[j][k] || u_props.older_r[i][k])
            );
          end
        end
        bnt_fv_assert u_inv_older_total (
            .i_ok(!i_rst_n || !listed[i] || !listed[j] ||
                (u_props.chain_r[i] != u_props.chain_r[j]) ||
                (u_props.older_r[i][j] != u_props.older_r[j][i]))
        );
        bnt_fv_assert u_inv_older_chain (
            .i_ok(!i_rst_n || !u_props.older_r[i][j] || (u_props.chain_r[i] == u_props.chain_r[j]))
        );
      end
    end

    // older lines that left the list have committed
    bnt_fv_assert u_inv_older_gone (
        .i_ok(!i_rst_n || ((u_props.older_r[i] & ~listed & ~u_props.committed_r) == '0) &&
            !u_props.older_r[i][i])
    );

    // lines off the list have committed, unposted lines stay allocated, releases follow posts
    bnt_fv_assert u_inv_unlisted (
        .i_ok(!i_rst_n || !u_props.act[i] || listed[i] || u_props.committed_r[i])
    );
    bnt_fv_assert u_inv_unposted_act (.i_ok(!i_rst_n || !unposted[i] || u_props.act[i]));
    bnt_fv_assert u_inv_release (
        .i_ok(!i_rst_n || !u_props.release_ok_r[i] || (u_props.posted_r[i] &&
            u_props.unlinked_r[i] && !u_props.alloc_r[i]))
    );
    bnt_fv_assert u_inv_posted (.i_ok(!i_rst_n || !u_props.posted_r[i] || u_props.committed_r[i]));
    bnt_fv_assert u_inv_unlink (.i_ok(!i_rst_n || !o_unlink[i] || u_props.act[i]));

    // next links
    bnt_fv_assert u_inv_next (
        .i_ok(!i_rst_n || !listed[i] || (u_ord.u_chain.next_vld_r[i] ==
            (u_ord.u_chain.tail_r[u_props.chain_r[i]] != TW'(i))) &&
            (!u_ord.u_chain.next_vld_r[i] || (listed[u_ord.u_chain.next_r[i]] &&
            (u_props.chain_r[u_ord.u_chain.next_r[i]] == u_props.chain_r[i]) &&
            (chain_rank[u_ord.u_chain.next_r[i]] == chain_rank[i] + 1'b1) &&
            u_props.older_r[u_ord.u_chain.next_r[i]][i])))
    );

    // starved requests in flight
    bnt_fv_assert u_inv_sreq (
        .i_ok(!i_rst_n || !u_props.sreq_r[i] || (u_props.done_r[i] && !u_props.committed_r[i] &&
            o_head[i] && u_props.act[i]))
    );
  end

  // chain heads, next heads and tails
  for (genvar c = 0; c < NCHAIN; c++) begin : g_chain
    logic [TW-1:0] head;
    logic [TW-1:0] nhead;
    logic [TW-1:0] tail;
    assign head  = u_ord.u_chain.head_r[c];
    assign nhead = u_ord.u_chain.nhead_r[c];
    assign tail  = u_ord.u_chain.tail_r[c];

    bnt_fv_assert u_inv_empty (
        .i_ok(!i_rst_n || u_ord.u_chain.vld_r[c] || ((chain_list[c] == '0) &&
            !u_ord.u_chain.nvld_r[c]))
    );
    bnt_fv_assert u_inv_head (
        .i_ok(!i_rst_n || !u_ord.u_chain.vld_r[c] || (chain_list[c][head] &&
            (chain_rank[head] == '0)))
    );
    bnt_fv_assert u_inv_nhead (
        .i_ok(!i_rst_n || !u_ord.u_chain.vld_r[c] || (u_ord.u_chain.nvld_r[c] ?
            (chain_list[c][nhead] && (chain_rank[nhead] == POS_W'(1))) :
            ($countones(
            chain_list[c]
        ) == 1)))
    );
    bnt_fv_assert u_inv_tail (
        .i_ok(!i_rst_n || !u_ord.u_chain.vld_r[c] || (chain_list[c][tail] &&
            (32'(chain_rank[tail]) == ($countones(
            chain_list[c]
        ) - 1))))
    );
  end

  bnt_fv_assert u_inv_pick (.i_ok(!i_rst_n || ($countones(u_ord.u_rlx.pick_r) <= 1)));

  // the head vector and each tracker's chain, kept beside the head indexes
  bnt_fv_assert u_inv_head_vec (
      .i_ok(!i_rst_n || (u_ord.u_chain.head_vec_r == u_ord.u_chain.head_vec))
  );
  for (genvar i = 0; i < NTRK; i++) begin : g_chain_of
    bnt_fv_assert u_inv_chain_of (
        .i_ok(!i_rst_n || (u_ord.u_chain.chain_r[i] == u_props.chain_r[i]))
    );
  end

  // with the home and the buffer always ready the write-data pipeline never stalls, the
  // buffer serves one read a cycle, and every line posts within its bound
  if (PROGRESS) begin : g_flow
    bnt_fv_assert u_inv_flow (
        .i_ok(!i_rst_n || ((u_ord.u_cq.u_skid.count_r == '0) &&
            (u_ord.u_cq.look_vld_r || (u_ord.u_cq.u_queue.count_r <= QCNT_W'(1)))))
    );
    for (genvar p = 0; p < NTRK; p++) begin : g_left
      bnt_fv_assert u_inv_left (
          .i_ok(!i_rst_n || !pos_vld[p] ||
              (32'(u_props.age_r[pos_idx[p]]) + 32'(pos_left[p]) <= 2 * NTRK + 3))
      );
    end
  end

  // reachability of the cases the properties speak about
  bnt_fv_cover u_c_strict_behind (
      .i_ok(i_rst_n && o_commit_valid && !u_props.relaxed_r[o_commit_idx] &&
          (u_props.older_r[o_commit_idx] != '0))
  );
  bnt_fv_cover u_c_relaxed_ahead (
      .i_ok(i_rst_n && o_commit_valid && u_props.relaxed_r[o_commit_idx] &&
          ((u_props.older_r[o_commit_idx] & ~u_props.committed_r) != '0))
  );
  bnt_fv_cover u_c_starve (.i_ok(i_rst_n && u_ord.starve_sel));
  bnt_fv_cover u_c_cut (.i_ok(i_rst_n && u_ord.cut_sel));
  bnt_fv_cover u_c_post_behind (
      .i_ok(i_rst_n && o_post_valid && (rank[o_post_idx] == '0) && ($countones(unposted) > 1))
  );
  bnt_fv_cover u_c_queue_full (.i_ok(i_rst_n && (32'(u_props.room_used) == CQD)));
  bnt_fv_cover u_c_reused (
      .i_ok(i_rst_n && o_commit_valid && u_props.alloc_r[o_commit_idx] == 1'b0 &&
          (u_props.older_r[o_commit_idx] & ~u_props.act) != '0)
  );

endmodule
