module bnt_req
  import bnt_pkg::*;
#(
    parameter int NTRK = NUM_TRK,
    parameter int NCHAIN = NUM_CHAIN,
    localparam int TW = $clog2(NTRK),
    localparam int RD_CNT_W = $clog2(NUM_RD + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // tracker state
    input trk_t            i_trk [NTRK],
    input logic [NTRK-1:0] i_head,

    // tracker events
    output logic                 o_issue_valid,
    output logic    [    TW-1:0] o_issue_idx,
    output req_op_e              o_issue_op,
    output logic                 o_issue_old_new,
    output logic    [SLOT_W-1:0] o_issue_old_slot,
    output logic                 o_beonly_valid,
    output logic    [    TW-1:0] o_beonly_idx,
    output logic                 o_grant_valid,
    output logic    [    TW-1:0] o_grant_idx,
    output logic                 o_grantd_valid,
    output logic    [    TW-1:0] o_grantd_idx,
    output logic                 o_grantd_poison,
    input  logic                 i_loss_valid,
    input  logic    [    TW-1:0] i_loss_idx,

    // old-data slots
    input  logic              i_oslot_vld,
    input  logic [SLOT_W-1:0] i_oslot_idx,
    output logic              o_oslot_take,

    // starved reservations
    output logic o_starve_take,
    input  logic i_starve_ok,

    // reads
    input  logic                i_rdreq_valid,
    output logic                o_rdreq_ready,
    input  logic [    RD_W-1:0] i_rdreq_entry,
    input  logic [ LADDR_W-1:0] i_rdreq_laddr,
    input  logic [RD_CNT_W-1:0] i_rdreq_queue,
    input  logic                i_rdreq_more,
    input  logic [  NUM_RD-1:0] i_rd_wait,
    input  logic [  SLOT_W-1:0] i_rd_slot    [NUM_RD],
    output logic                o_rdd_valid,
    output logic [    RD_W-1:0] o_rdd_entry,
    output logic                o_rdd_poison,

    // inbound data to the buffer
    output logic              o_ind_valid,
    output logic [SLOT_W-1:0] o_ind_slot,
    output logic [DATA_W-1:0] o_ind_data,
    output logic              o_ind_poison,

    // host request channel
    output logic                   o_hp_req_valid,
    input  logic                   i_hp_req_ready,
    output req_op_e                o_hp_req_op,
    output logic    [HP_TAG_W-1:0] o_hp_req_tag,
    output logic    [ LADDR_W-1:0] o_hp_req_addr,

    // host response channel
    input  logic                i_hp_rsp_valid,
    output logic                o_hp_rsp_ready,
    input  logic [HP_TAG_W-1:0] i_hp_rsp_tag,

    // host read data channel
    input  logic                   i_hp_rd_valid,
    output logic                   o_hp_rd_ready,
    input  rdd_op_e                i_hp_rd_op,
    input  logic    [HP_TAG_W-1:0] i_hp_rd_tag,
    input  logic                   i_hp_rd_poison,
    input  logic    [  DATA_W-1:0] i_hp_rd_data,

    // protocol errors
    output logic [NUM_PERR-1:0] o_perr,
    output logic [HP_TAG_W-1:0] o_perr_tag
);

  localparam int CW = (NCHAIN > 1) ? $clog2(NCHAIN) : 1;
  localparam int NREQ = NTRK + 1;
  localparam int PW = $clog2(NREQ);
  localparam int TAG_CMP_W = HP_TAG_W + 1;

  // per-tracker request kinds, from live state
  logic    [    NTRK-1:0] base_ok;
  logic    [    NTRK-1:0] norm_ok;
  logic    [    NTRK-1:0] held_d;
  logic    [    NTRK-1:0] lost;
  logic    [    NTRK-1:0] want_d;
  logic    [    NTRK-1:0] slot_ok;
  logic    [    NTRK-1:0] chain_free;
  logic    [    NTRK-1:0] kind_own;
  logic    [    NTRK-1:0] kind_ownd;
  logic    [    NTRK-1:0] kind_fall;
  logic    [    NTRK-1:0] kind_upg;
  logic    [    NTRK-1:0] kind_give;
  logic    [    NTRK-1:0] kind_starve;
  logic    [    NTRK-1:0] trk_elig;

  // pick stage
  logic    [    NREQ-1:0] pick_req;
  logic    [    NREQ-1:0] pick_gnt;
  logic                   pick_any;
  logic    [      PW-1:0] pick_idx;
  logic                   pick_open;
  logic                   pick_load;
  logic                   gnt_vld_r;
  logic    [    NREQ-1:0] gnt_vec_r;
  logic    [      TW-1:0] gnt_idx_r;
  logic                   gnt_rd_r;

  // read turn
  logic    [RD_CNT_W-1:0] turn_left_r;
  logic                   turn_more;

  // issue stage
  logic    [      TW-1:0] sel;
  logic                   sel_lost;
  logic                   sel_ownd;
  logic                   sel_fall;
  logic                   sel_upg;
  logic                   sel_give;
  logic                   sel_starve;
  logic                   sel_take;
  logic                   sel_be;
  logic                   live_ok;
  logic                   can_load;
  logic                   go;
  logic                   consumed;
  logic                   issue_go;
  logic                   rd_go;
  req_op_e                issue_op;

  // request output register
  logic                   req_vld_r;
  req_op_e                req_op_r;
  logic    [HP_TAG_W-1:0] req_tag_r;
  logic    [ LADDR_W-1:0] req_addr_r;
  logic                   req_hs;

  // starved request in flight per chain
  logic    [  NCHAIN-1:0] starve_busy_r;
  logic    [      TW-1:0] starve_idx_r      [NCHAIN];
  logic    [      CW-1:0] sel_chain;

  // outstanding ops per tracker
  logic    [    NTRK-1:0] pend_own_r;
  logic    [    NTRK-1:0] pend_ownd_r;

  // inbound decode
  logic                   ready_r;
  logic                   rsp_hs;
  logic                   rd_hs;
  logic    [      TW-1:0] rsp_idx;
  logic    [      TW-1:0] rd_idx;
  logic    [    RD_W-1:0] rd_entry;
  logic                   rsp_in_range;
  logic                   rd_in_range;
  logic                   rd_entry_in_range;
  logic                   rsp_ok;
  logic                   gd_ok;
  logic                   rdd_ok;
  logic    [  NUM_RD-1:0] rd_wait_sent;
  logic                   rd_is_gd;
  logic    [NUM_PERR-1:0] perr_nxt;
  logic    [NUM_PERR-1:0] perr_r;
  logic    [HP_TAG_W-1:0] perr_tag_r;

  // inbound buffer write, one cycle after the handshake
  logic                   ind_vld_r;
  logic    [  SLOT_W-1:0] ind_slot_r;
  logic    [  DATA_W-1:0] ind_data_r;
  logic                   ind_poison_r;

  // eligibility from live state
  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      base_ok[i] = i_trk[i].act && !i_trk[i].wait_pred && !i_trk[i].rereq_wait &&
          !i_trk[i].committed;
      want_d[i] = i_trk[i].need_d && !i_trk[i].be_only;
      slot_ok[i] = i_trk[i].old_vld || i_oslot_vld;
      chain_free[i] = !starve_busy_r[i_trk[i].chain[CW-1:0]];
      norm_ok[i] = base_ok[i] && (i_trk[i].own == OWN_IDLE) && !i_trk[i].starved;
      held_d[i] = base_ok[i] && (i_trk[i].own == OWN_HELD) && !i_trk[i].upg &&
          i_trk[i].data_done && i_trk[i].need_d && !i_trk[i].old_here && !i_trk[i].be_only;
      lost[i] = (i_trk[i].losses != '0);

      kind_own[i] = norm_ok[i] && !want_d[i];
      // old data is asked for once the line's own data is written, so every old-data slot
      // belongs to a line that can finish without more W
      kind_ownd[i] = norm_ok[i] && want_d[i] && i_trk[i].data_done && slot_ok[i];
      kind_fall[i] = norm_ok[i] && want_d[i] && i_trk[i].data_done && !slot_ok[i] && i_head[i];
      kind_upg[i] = held_d[i] && slot_ok[i];
      kind_give[i] = held_d[i] && !slot_ok[i] && i_head[i];
      kind_starve[i] = base_ok[i] && (i_trk[i].own == OWN_IDLE) && i_trk[i].starved &&
          i_head[i] && i_trk[i].data_done && i_starve_ok && chain_free[i];
    end
  end

  assign trk_elig  = kind_own | kind_ownd | kind_fall | kind_upg | kind_give | kind_starve;

  // round-robin pick over trackers and the read request
  assign pick_req  = {i_rdreq_valid, trk_elig} & ~(gnt_vld_r ? gnt_vec_r : '0);
  assign pick_load = pick_open && pick_any && !turn_more;

  bnt_rr_arb #(
      .N(NREQ)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pick_req),
      .i_advance  (pick_load),
      .o_gnt      (pick_gnt),
      .o_gnt_valid(pick_any),
      .o_gnt_idx  (pick_idx)
  );

  // the read request's grant is taken from its own bit
  logic unused_pick_top;
  assign unused_pick_top = ^pick_idx[PW-1:TW];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gnt_vld_r <= 1'b0;
      gnt_vec_r <= '0;
      gnt_rd_r  <= 1'b0;
    end else if (turn_more) begin
      gnt_vld_r <= 1'b1;
      gnt_vec_r <= {1'b1, NTRK'(0)};
      gnt_rd_r  <= 1'b1;
    end else if (pick_open) begin
      gnt_vld_r <= pick_any;
      gnt_vec_r <= pick_gnt;
      gnt_rd_r  <= pick_gnt[NTRK];
    end
  end

  // the tracker index is loaded on every pick, as a read pick does not use it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gnt_idx_r <= '0;
    end else if (pick_open) begin
      gnt_idx_r <= pick_idx[TW-1:0];
    end
  end

  // a read turn takes the lines waiting when the read request won, one pick each, and
  // leaves the pointer past the read request. Lines that join later queue in bnt_rd behind
  // those counted, so no read entry issues twice in one turn. The count is taken at every
  // pick, off the arbiter's path, and is used only by a read pick.
  assign turn_more = gnt_vld_r && gnt_rd_r && i_rdreq_valid && can_load && (turn_left_r != '0) &&
      i_rdreq_more;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_left_r <= '0;
    end else if (turn_more) begin
      turn_left_r <= turn_left_r - 1'b1;
    end else if (pick_open) begin
      turn_left_r <= i_rdreq_queue;
    end
  end

  // re-check the pick against live state
  assign sel = gnt_idx_r;
  assign sel_lost = i_loss_valid && (i_loss_idx == sel);
  assign sel_ownd = kind_ownd[sel];
  assign sel_fall = kind_fall[sel];
  assign sel_upg = kind_upg[sel];
  assign sel_give = kind_give[sel];
  assign sel_starve = kind_starve[sel];
  assign sel_take = (sel_ownd || sel_upg) && !i_trk[sel].old_vld;
  assign sel_be = !i_trk[sel].full && !i_trk[sel].be_only;
  assign sel_chain = i_trk[sel].chain[CW-1:0];

  assign live_ok = gnt_vld_r && (gnt_rd_r ? i_rdreq_valid : (trk_elig[sel] && !sel_lost));
  assign can_load = !req_vld_r || i_hp_req_ready;
  assign go = live_ok && ((!gnt_rd_r && sel_give) || can_load);
  assign consumed = gnt_vld_r && (!live_ok || go);
  assign pick_open = !gnt_vld_r || consumed;
  assign issue_go = go && !gnt_rd_r && !sel_give;
  assign rd_go = go && gnt_rd_r;
  assign issue_op = (sel_ownd || sel_upg) ? REQ_OWN_D : REQ_OWN;

  // tracker events
  assign o_issue_valid = issue_go;
  assign o_issue_idx = sel;
  assign o_issue_op = issue_op;
  assign o_issue_old_new = issue_go && sel_take;
  assign o_issue_old_slot = i_oslot_idx;
  assign o_oslot_take = issue_go && sel_take;
  assign o_starve_take = issue_go && sel_starve;
  assign o_beonly_valid = go && !gnt_rd_r && (sel_give || sel_fall || (sel_starve && sel_be));
  assign o_beonly_idx = sel;
  assign o_rdreq_ready = rd_go;

  // request output register
  assign req_hs = req_vld_r && i_hp_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_vld_r <= 1'b0;
    end else if (issue_go || rd_go) begin
      req_vld_r <= 1'b1;
    end else if (i_hp_req_ready) begin
      req_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_go) begin
      req_op_r   <= REQ_RD_ONCE;
      req_tag_r  <= HP_TAG_W'(i_rdreq_entry);
      req_addr_r <= i_rdreq_laddr;
    end else if (issue_go) begin
      req_op_r   <= issue_op;
      req_tag_r  <= HP_TAG_W'(sel);
      req_addr_r <= i_trk[sel].laddr;
    end
  end

  assign o_hp_req_valid = req_vld_r;
  assign o_hp_req_op = req_op_r;
  assign o_hp_req_tag = req_tag_r;
  assign o_hp_req_addr = req_addr_r;

  // one starved request per chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_busy_r <= '0;
    end else begin
      for (int c = 0; c < NCHAIN; c++) begin
        if (issue_go && sel_starve && (sel_chain == CW'(c))) begin
          starve_busy_r[c] <= 1'b1;
        end else if (o_grant_valid && (o_grant_idx == starve_idx_r[c])) begin
          starve_busy_r[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NCHAIN; c++) begin
      if (issue_go && sel_starve && (sel_chain == CW'(c))) begin
        starve_idx_r[c] <= sel;
      end
    end
  end

  // ready outside reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_hp_rsp_ready = ready_r;
  assign o_hp_rd_ready = ready_r;

  // inbound tag decode
  assign rsp_hs = i_hp_rsp_valid && ready_r;
  assign rd_hs = i_hp_rd_valid && ready_r;
  assign rsp_idx = i_hp_rsp_tag[TW-1:0];
  assign rd_idx = i_hp_rd_tag[TW-1:0];
  assign rd_entry = i_hp_rd_tag[RD_W-1:0];
  assign rsp_in_range = TAG_CMP_W'(i_hp_rsp_tag) < TAG_CMP_W'(NTRK);
  assign rd_in_range = TAG_CMP_W'(i_hp_rd_tag) < TAG_CMP_W'(NTRK);
  assign rd_entry_in_range = TAG_CMP_W'(i_hp_rd_tag) < TAG_CMP_W'(NUM_RD);
  assign rd_is_gd = (i_hp_rd_op == RDD_GRANT_D);

  assign rsp_ok = rsp_hs && rsp_in_range && pend_own_r[rsp_idx];
  assign gd_ok = rd_hs && rd_is_gd && rd_in_range && pend_ownd_r[rd_idx];
  assign rdd_ok = rd_hs && !rd_is_gd && rd_entry_in_range && rd_wait_sent[rd_entry];

  // bnt_rd marks an entry as waiting once its RD_ONCE is loaded, so the entry held in the
  // request output register is masked until the cycle after its handshake
  always_comb begin
    rd_wait_sent = i_rd_wait;
    if (req_vld_r && (req_op_r == REQ_RD_ONCE)) begin
      rd_wait_sent[req_tag_r[RD_W-1:0]] = 1'b0;
    end
  end

  // grant events, one per channel
  assign o_grant_valid = rsp_ok;
  assign o_grant_idx = rsp_idx;
  assign o_grantd_valid = gd_ok;
  assign o_grantd_idx = rd_idx;
  assign o_grantd_poison = i_hp_rd_poison;

  // read data and inbound buffer write
  assign o_rdd_valid = rdd_ok;
  assign o_rdd_entry = rd_entry;
  assign o_rdd_poison = i_hp_rd_poison;

  // slot lookup and buffer write one cycle after the handshake, with the buffer forwarding a
  // read of the same slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ind_vld_r <= 1'b0;
    end else begin
      ind_vld_r <= gd_ok || rdd_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gd_ok || rdd_ok) begin
      ind_slot_r   <= gd_ok ? i_trk[rd_idx].old_slot : i_rd_slot[rd_entry];
      ind_data_r   <= i_hp_rd_data;
      ind_poison_r <= i_hp_rd_poison;
    end
  end

  assign o_ind_valid  = ind_vld_r;
  assign o_ind_slot   = ind_slot_r;
  assign o_ind_data   = ind_data_r;
  assign o_ind_poison = ind_poison_r;

  // outstanding ops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_own_r  <= '0;
      pend_ownd_r <= '0;
    end else begin
      for (int i = 0; i < NTRK; i++) begin
        if (req_hs && (req_tag_r == HP_TAG_W'(i)) && (req_op_r == REQ_OWN)) begin
          pend_own_r[i] <= 1'b1;
        end else if (rsp_ok && (rsp_idx == TW'(i))) begin
          pend_own_r[i] <= 1'b0;
        end
        if (req_hs && (req_tag_r == HP_TAG_W'(i)) && (req_op_r == REQ_OWN_D)) begin
          pend_ownd_r[i] <= 1'b1;
        end else if (gd_ok && (rd_idx == TW'(i))) begin
          pend_ownd_r[i] <= 1'b0;
        end
      end
    end
  end

  // protocol errors
  assign perr_nxt[PERR_GRANT]   = rsp_hs && !rsp_ok;
  assign perr_nxt[PERR_GRANT_D] = rd_hs && rd_is_gd && !gd_ok;
  assign perr_nxt[PERR_RD_DATA] = rd_hs && !rd_is_gd && !rdd_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      perr_r     <= '0;
      perr_tag_r <= '0;
    end else begin
      perr_r <= perr_nxt;
      if (perr_nxt[PERR_GRANT_D] || perr_nxt[PERR_RD_DATA]) begin
        perr_tag_r <= i_hp_rd_tag;
      end else if (perr_nxt[PERR_GRANT]) begin
        perr_tag_r <= i_hp_rsp_tag;
      end
    end
  end

  assign o_perr = perr_r;
  assign o_perr_tag = perr_tag_r;

  // request channel
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_hp_req_valid && !i_hp_req_ready |=> o_hp_req_valid && $stable(
      o_hp_req_op
  ) && $stable(
      o_hp_req_tag
  ) && $stable(
      o_hp_req_addr
  ));
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt_vec_r));
  a_rdreq_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rdreq_ready |-> i_rdreq_valid);
  a_turn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gnt_vld_r && gnt_rd_r |-> 32'(turn_left_r) < NUM_RD);
  a_turn_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> turn_left_r == '0);
  a_turn_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && turn_more |=> turn_left_r == $past(
      turn_left_r
  ) - 1'b1);
  a_turn_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) turn_more |-> rd_go && pick_open);
  a_turn_presented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && turn_more |=> gnt_vld_r && gnt_rd_r && i_rdreq_valid);
  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue_go && rd_go));

  // issue rules
  a_pend_one_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_own_r & pend_ownd_r) == '0);
  a_issue_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid |-> !pend_own_r[o_issue_idx] && !pend_ownd_r[o_issue_idx]);
  a_issue_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && i_loss_valid |-> i_loss_idx != o_issue_idx);
  a_oslot_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_oslot_take |-> i_oslot_vld);
  a_issue_no_repeat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_issue_valid |=> !(o_issue_valid && o_issue_idx == $past(
      o_issue_idx
  )));
  a_starve_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_starve_take |-> !starve_busy_r[sel_chain]);
  a_starve_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_starve_take |-> i_starve_ok);
  a_upg_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && (i_trk[o_issue_idx].own == OWN_HELD) |->
      (o_issue_op == REQ_OWN_D) && (i_trk[o_issue_idx].losses == '0));
  a_starve_issue_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && i_trk[o_issue_idx].starved |-> (o_issue_op == REQ_OWN) && o_starve_take);

  // inbound rules
  a_ready_hi :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n |=> o_hp_rsp_ready && o_hp_rd_ready);
  a_rdd_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rdd_valid |-> i_rd_wait[o_rdd_entry]);
  a_rdd_after_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rdd_valid |-> !(req_vld_r && (req_op_r == REQ_RD_ONCE) &&
      (req_tag_r[RD_W-1:0] == o_rdd_entry)));
  a_rdd_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_hp_rd_valid && o_hp_rd_ready && (i_hp_rd_op == RDD_RD_DATA) && !o_rdd_valid |=>
      o_perr[PERR_RD_DATA]);

  generate
    for (genvar g = 0; g < NUM_RD; g++) begin : g_rd_inv
      // an entry starts to wait only as its RD_ONCE enters the request output register
      a_rd_wait_start :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && !i_rd_wait[g] |=> !i_rd_wait[g] ||
          (req_vld_r && (req_op_r == REQ_RD_ONCE) && (req_tag_r[RD_W-1:0] == RD_W'(g))));
    end
  endgenerate

  // starved trackers
  generate
    for (genvar g = 0; g < NTRK; g++) begin : g_trk_inv
      // a line with a loss is be_only from its data write on, so it never needs an upgrade
      a_held_d_no_loss :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) held_d[g] |-> !lost[g]);
      a_starved_no_ownd :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_trk[g].act && i_trk[g].starved |-> !i_trk[g].upg && !pend_ownd_r[g] &&
          !(req_vld_r && (req_op_r == REQ_OWN_D) && (req_tag_r == HP_TAG_W'(g))));
    end
  endgenerate

endmodule
