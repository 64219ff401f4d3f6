module bnt_buf
  import bnt_pkg::*;
#(
    parameter int NSLOT = NUM_SLOT
) (
    input logic i_clk,
    input logic i_rst_n,

    // slot pool
    output logic              o_wslot_vld,
    output logic [SLOT_W-1:0] o_wslot_idx,
    input  logic              i_wslot_take,
    output logic              o_oslot_vld,
    output logic [SLOT_W-1:0] o_oslot_idx,
    input  logic              i_oslot_take,
    output logic              o_rslot_vld,
    output logic [SLOT_W-1:0] o_rslot_idx,
    input  logic              i_rslot_take,
    input  logic              i_rel_valid,
    input  logic [SLOT_W-1:0] i_rel_data_slot,
    input  logic              i_rel_old_vld,
    input  logic [SLOT_W-1:0] i_rel_old_slot,
    input  logic              i_rfree_valid,
    input  logic [SLOT_W-1:0] i_rfree_slot,
    input  logic              i_pin_valid,
    input  logic [SLOT_W-1:0] i_pin_slot,
    input  logic              i_unpin_valid,
    input  logic [SLOT_W-1:0] i_unpin_slot,

    // write port: inbound data
    input logic              i_ind_valid,
    input logic [SLOT_W-1:0] i_ind_slot,
    input logic [DATA_W-1:0] i_ind_data,
    input logic              i_ind_poison,

    // write port: w segments
    input  logic              i_wseg_valid,
    output logic              o_wseg_ready,
    input  logic [SLOT_W-1:0] i_wseg_slot,
    input  logic [STRB_W-1:0] i_wseg_mask,
    input  logic              i_wseg_poison,
    input  logic [DATA_W-1:0] i_wseg_data,

    // read port
    input  logic              i_sbuf_req,
    input  logic [SLOT_W-1:0] i_sbuf_slot,
    input  logic              i_cbuf_req,
    input  logic [SLOT_W-1:0] i_cbuf_slot,
    output logic              o_cbuf_gnt,
    input  logic              i_rbuf_req,
    input  logic [SLOT_W-1:0] i_rbuf_slot,
    output logic              o_rbuf_gnt,
    output logic [DATA_W-1:0] o_rdata,
    output logic [STRB_W-1:0] o_rmask,
    output logic              o_rpoison
);

  localparam int CNT_W = $clog2(NSLOT + 1);
  localparam int RCNT_W = $clog2(NUM_RD + 1);
  localparam int AGE_W = $clog2(AGE_LIMIT + 1);
  localparam logic [CNT_W-1:0] NSLOT_CNT = CNT_W'(NSLOT);
  localparam logic [RCNT_W-1:0] RD_MAX = RCNT_W'(NUM_RD);
  localparam logic [AGE_W-1:0] AGE_MAX = AGE_W'(AGE_LIMIT);

  // partial segments written back to back before pacing
  localparam int PARTIAL_BURST = 16;
  localparam int PACE_CNT_W = $clog2(PARTIAL_BURST + 2);
  localparam logic [PACE_CNT_W-1:0] PACE_MAX = PACE_CNT_W'(PARTIAL_BURST);

  // W leaves OLD_SLOT_RESERVE slots for old data, so lines that hold their data can always
  // take an old-data slot, and reads leave two slots more. The count includes the offers.
  // The offers load the lowest, the second and the highest free slot, so the old-data offer
  // needs NUM_OFFER free slots besides the offers counted, more than five in all. A reserve of
  // at least NUM_OFFER keeps a free slot to load the data offer whenever it is taken.
  localparam int NUM_OFFER = 3;
  localparam logic [CNT_W-1:0] DATA_MIN = CNT_W'(OLD_SLOT_RESERVE);
  localparam logic [CNT_W-1:0] READ_MIN = CNT_W'(OLD_SLOT_RESERVE + 2);
  localparam logic [CNT_W-1:0] OLD_MIN = CNT_W'(2 * NUM_OFFER - 1);

  if (NSLOT > (1 << SLOT_W) || OLD_SLOT_RESERVE < NUM_OFFER || NSLOT <= OLD_SLOT_RESERVE + 2)
  begin : g_param_check
    $error("bnt_buf: slot count and reserve do not fit");
  end

  function automatic logic [NSLOT-1:0] decode(input logic [SLOT_W-1:0] idx);
    logic [NSLOT-1:0] vec;
    vec = '0;
    for (int s = 0; s < NSLOT; s++) begin
      vec[s] = (idx == SLOT_W'(s));
    end
    return vec;
  endfunction

  // slot pool state
  logic [ NSLOT-1:0] free_r;
  logic [ CNT_W-1:0] free_cnt_r;
  logic [RCNT_W-1:0] rd_held_r;
  logic              data_offer_vld_r;
  logic [SLOT_W-1:0] data_offer_idx_r;
  logic              old_offer_vld_r;
  logic [SLOT_W-1:0] old_offer_idx_r;
  logic              read_offer_vld_r;
  logic [SLOT_W-1:0] read_offer_idx_r;
  logic [ NSLOT-1:0] pin_r;
  logic [ NSLOT-1:0] kept_r;

  logic              above_data;
  logic              above_read;
  logic              above_old;
  logic [ NSLOT-1:0] pick_low;
  logic [ NSLOT-1:0] free_rest;
  logic [ NSLOT-1:0] pick_second;
  logic [ NSLOT-1:0] pick_high;
  logic              any_free;
  logic              data_offer_load;
  logic              old_offer_load;
  logic              read_offer_load;
  logic              old_offer_return;
  logic              read_offer_return;
  logic [ NSLOT-1:0] pin_set;
  logic [ NSLOT-1:0] unpin_clr;
  logic              rel_data_keep;
  logic              rel_data_ret;
  logic              unpin_ret;
  logic [ NSLOT-1:0] free_set;
  logic [ NSLOT-1:0] free_clr;
  logic [       1:0] take_cnt;
  logic [       2:0] free_cnt_add;
  logic [ CNT_W-1:0] free_cnt_base;
  logic [ CNT_W-1:0] free_cnt_nxt;

  // slot picks from the registered free vector
  assign any_free = |free_r;
  assign pick_low = free_r & ~(NSLOT'(vector_fill_up(VECTOR_W'(free_r), NSLOT)) << 1);
  assign free_rest = free_r & ~pick_low;
  assign pick_second = free_rest & ~(NSLOT'(vector_fill_up(VECTOR_W'(free_rest), NSLOT)) << 1);
  assign pick_high = free_r & ~(NSLOT'(vector_fill_down(VECTOR_W'(free_r), NSLOT)) >> 1);
  assign above_data = (free_cnt_r > DATA_MIN);
  assign above_read = (free_cnt_r > READ_MIN);
  assign above_old = (free_cnt_r > OLD_MIN);

  // offers
  assign o_wslot_vld = data_offer_vld_r && above_data;
  assign o_wslot_idx = data_offer_idx_r;
  assign o_oslot_vld = old_offer_vld_r && above_old;
  assign o_oslot_idx = old_offer_idx_r;
  assign o_rslot_vld = read_offer_vld_r && above_read && (rd_held_r < RD_MAX);
  assign o_rslot_idx = read_offer_idx_r;

  // refills and returns
  assign data_offer_load = (!data_offer_vld_r || i_wslot_take) && any_free;
  assign old_offer_load = (!old_offer_vld_r || i_oslot_take) && above_old;
  assign read_offer_load = (!read_offer_vld_r || i_rslot_take) && above_read;
  assign old_offer_return = old_offer_vld_r && !above_old;
  assign read_offer_return = read_offer_vld_r && !above_read;

  assign free_clr = (data_offer_load ? pick_low : '0) | (old_offer_load ? pick_second : '0) |
      (read_offer_load ? pick_high : '0);

  // pinned slots
  // A read that copies a committed line pins the line's data slot, and several reads may pin
  // one slot; bnt_rd unpins it when the last of them has been read out. A release of a pinned
  // data slot keeps it out of the pool (kept) until the unpin returns it. An unpin in the
  // release's cycle returns the slot at the release. A pin names the data slot of a
  // committed, unposted tracker, which is released two cycles after the pin at the earliest.
  // A pin never lowers the free count, because the slot was a write's and stays held.
  assign pin_set = i_pin_valid ? decode(i_pin_slot) : '0;
  assign unpin_clr = i_unpin_valid ? decode(i_unpin_slot) : '0;
  assign rel_data_keep = i_rel_valid && pin_r[i_rel_data_slot] &&
      !(i_unpin_valid && (i_unpin_slot == i_rel_data_slot));
  assign rel_data_ret = i_rel_valid && !rel_data_keep;
  assign unpin_ret = i_unpin_valid && kept_r[i_unpin_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pin_r  <= '0;
      kept_r <= '0;
    end else begin
      pin_r  <= (pin_r & ~unpin_clr) | pin_set;
      kept_r <= (kept_r & ~unpin_clr) | (rel_data_keep ? decode(i_rel_data_slot) : '0);
    end
  end

  always_comb begin
    free_set = '0;
    if (rel_data_ret) begin
      free_set = free_set | decode(i_rel_data_slot);
    end
    if (unpin_ret) begin
      free_set = free_set | decode(i_unpin_slot);
    end
    if (i_rel_valid && i_rel_old_vld) begin
      free_set = free_set | decode(i_rel_old_slot);
    end
    if (i_rfree_valid) begin
      free_set = free_set | decode(i_rfree_slot);
    end
    if (old_offer_return) begin
      free_set = free_set | decode(old_offer_idx_r);
    end
    if (read_offer_return) begin
      free_set = free_set | decode(read_offer_idx_r);
    end
  end

  assign take_cnt = 2'(i_wslot_take) + 2'(i_oslot_take) + 2'(i_rslot_take);
  assign free_cnt_add = 3'(rel_data_ret) + 3'(i_rel_valid && i_rel_old_vld) +
      3'(i_rfree_valid) + 3'(unpin_ret);

  // free count, the late takes only select
  assign free_cnt_base = free_cnt_r + CNT_W'(free_cnt_add);

  always_comb begin
    case (take_cnt)
      2'd0: free_cnt_nxt = free_cnt_base;
      2'd1: free_cnt_nxt = free_cnt_base - CNT_W'(1);
      2'd2: free_cnt_nxt = free_cnt_base - CNT_W'(2);
      default: free_cnt_nxt = free_cnt_base - CNT_W'(3);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r           <= '1;
      free_cnt_r       <= NSLOT_CNT;
      rd_held_r        <= '0;
      data_offer_vld_r <= 1'b0;
      old_offer_vld_r  <= 1'b0;
      read_offer_vld_r <= 1'b0;
    end else begin
      free_r     <= (free_r & ~free_clr) | free_set;
      free_cnt_r <= free_cnt_nxt;
      rd_held_r  <= rd_held_r + RCNT_W'(i_rslot_take) - RCNT_W'(i_rfree_valid);

      if (data_offer_load) begin
        data_offer_vld_r <= 1'b1;
      end else if (i_wslot_take) begin
        data_offer_vld_r <= 1'b0;
      end

      if (old_offer_load) begin
        old_offer_vld_r <= 1'b1;
      end else if (i_oslot_take || old_offer_return) begin
        old_offer_vld_r <= 1'b0;
      end

      if (read_offer_load) begin
        read_offer_vld_r <= 1'b1;
      end else if (i_rslot_take || read_offer_return) begin
        read_offer_vld_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_offer_load) begin
      data_offer_idx_r <= SLOT_W'(vector_encode(VECTOR_W'(pick_low), NSLOT));
    end
    if (old_offer_load) begin
      old_offer_idx_r <= SLOT_W'(vector_encode(VECTOR_W'(pick_second), NSLOT));
    end
    if (read_offer_load) begin
      read_offer_idx_r <= SLOT_W'(vector_encode(VECTOR_W'(pick_high), NSLOT));
    end
  end

  // read port
  logic              r_aged;
  logic [ AGE_W-1:0] r_age_r;
  logic              gnt_snp;
  logic              gnt_cq;
  logic              gnt_r;
  logic              rd_en;
  logic [SLOT_W-1:0] rd_slot;
  logic              rpoison;

  // write port
  logic              wseg_wr;
  logic              wr_en;
  logic [SLOT_W-1:0] wr_slot;
  logic [DATA_W-1:0] wr_data;
  logic [STRB_W-1:0] wr_mask;

  // ram
  logic [DATA_W-1:0] ram_rdata;
  logic [STRB_W-1:0] ram_rmask;

  // per-slot poison
  logic [ NSLOT-1:0] poison_r;

  // read port arbitration
  assign r_aged = i_rbuf_req && (r_age_r == AGE_MAX);

  always_comb begin
    gnt_snp = 1'b0;
    gnt_cq  = 1'b0;
    gnt_r   = 1'b0;
    if (i_sbuf_req) begin
      gnt_snp = 1'b1;
    end else if (r_aged) begin
      gnt_r = 1'b1;
    end else if (i_cbuf_req) begin
      gnt_cq = 1'b1;
    end else if (i_rbuf_req) begin
      gnt_r = 1'b1;
    end
  end

  assign o_cbuf_gnt = gnt_cq;
  assign o_rbuf_gnt = gnt_r;
  assign rd_en = gnt_snp || gnt_cq || gnt_r;

  always_comb begin
    rd_slot = i_sbuf_slot;
    if (gnt_cq) begin
      rd_slot = i_cbuf_slot;
    end else if (gnt_r) begin
      rd_slot = i_rbuf_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_age_r <= '0;
    end else if (!i_rbuf_req || gnt_r) begin
      r_age_r <= '0;
    end else if (r_age_r != AGE_MAX) begin
      r_age_r <= r_age_r + 1'b1;
    end
  end

  // write port arbitration
  // Every partial segment brings its old data onto this port later. A long run of them is
  // paced to one segment every second cycle, because its grants would otherwise return as a
  // run that holds W off while their lines queue for the commit queue's two reads, holding
  // two slots each, until W stalls for slots.
  logic                  wseg_partial;
  logic                  pace_wr;
  logic [PACE_CNT_W-1:0] pace_debt_r;
  logic [PACE_CNT_W-1:0] pace_debt_nxt;
  logic                  pace_hold_r;

  assign wseg_partial = !(&i_wseg_mask);
  assign o_wseg_ready = !i_ind_valid && !(wseg_partial && pace_hold_r);
  assign wseg_wr = i_wseg_valid && o_wseg_ready;
  assign wr_en = i_ind_valid || wseg_wr;

  // pace debt, two a partial segment and one off a cycle
  assign pace_wr = wseg_wr && wseg_partial;

  always_comb begin
    pace_debt_nxt = pace_debt_r;
    if (pace_debt_r != '0) begin
      pace_debt_nxt = pace_debt_r - 1'b1;
    end
    if (pace_wr) begin
      pace_debt_nxt = pace_debt_nxt + PACE_CNT_W'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pace_debt_r <= '0;
      pace_hold_r <= 1'b0;
    end else begin
      pace_debt_r <= pace_debt_nxt;
      pace_hold_r <= (pace_debt_nxt > PACE_MAX);
    end
  end

  // every write is a whole slot, so the byte enables stay set and the mask is always written
  assign wr_slot = i_ind_valid ? i_ind_slot : i_wseg_slot;
  assign wr_data = i_ind_valid ? i_ind_data : i_wseg_data;
  assign wr_mask = i_ind_valid ? '1 : i_wseg_mask;

  bnt_ram_1r1w #(
      .DEPTH(NSLOT)
  ) u_ram (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_wen       (wr_en),
      .i_waddr     (wr_slot),
      .i_wbe       ('1),
      .i_wdata     (wr_data),
      .i_wmask_en  (1'b1),
      .i_wmask     (wr_mask),
      .i_ren       (rd_en),
      .i_raddr     (rd_slot),
      .i_rmask_addr(rd_slot),
      .o_rdata     (ram_rdata),
      .o_rmask     (ram_rmask)
  );

  // poison bits
  logic [NSLOT-1:0] take_vec;
  logic [NSLOT-1:0] ind_vec;
  logic [NSLOT-1:0] wseg_vec;

  assign ind_vec  = i_ind_valid ? decode(i_ind_slot) : '0;
  assign wseg_vec = wseg_wr ? decode(i_wseg_slot) : '0;

  always_comb begin
    take_vec = '0;
    if (i_wslot_take) begin
      take_vec = take_vec | decode(data_offer_idx_r);
    end
    if (i_oslot_take) begin
      take_vec = take_vec | decode(old_offer_idx_r);
    end
    if (i_rslot_take) begin
      take_vec = take_vec | decode(read_offer_idx_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poison_r <= '0;
    end else begin
      for (int s = 0; s < NSLOT; s++) begin
        if (take_vec[s]) begin
          poison_r[s] <= 1'b0;
        end else if (ind_vec[s]) begin
          poison_r[s] <= i_ind_poison;
        end else if (wseg_vec[s]) begin
          poison_r[s] <= i_wseg_poison;
        end
      end
    end
  end

  // read poison
  // The slot is looked up from the registered read address in the data cycle. The
  // registers then hold any write of the read cycle, as the ram does.
  logic [SLOT_W-1:0] rd_slot_r;

  always_ff @(posedge i_clk) begin
    if (rd_en) begin
      rd_slot_r <= rd_slot;
    end
  end

  assign rpoison   = poison_r[rd_slot_r];

  assign o_rdata   = ram_rdata;
  assign o_rmask   = ram_rmask;
  assign o_rpoison = rpoison;

  // slot pool invariants
  logic [NSLOT-1:0] offered;

  always_comb begin
    offered = '0;
    if (data_offer_vld_r) begin
      offered = offered | decode(data_offer_idx_r);
    end
    if (old_offer_vld_r) begin
      offered = offered | decode(old_offer_idx_r);
    end
    if (read_offer_vld_r) begin
      offered = offered | decode(read_offer_idx_r);
    end
  end

  a_wtake_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wslot_take |-> o_wslot_vld);
  a_otake_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_oslot_take |-> o_oslot_vld);
  a_rtake_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rslot_take |-> o_rslot_vld);

  a_offers_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (offered & free_r) == '0);
  a_offers_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      offered
  ) == (32'(data_offer_vld_r) + 32'(old_offer_vld_r) + 32'(read_offer_vld_r)));
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_cnt_r) == $countones(
      free_r
  ) + $countones(
      offered
  ));

  a_rel_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rel_valid |-> !free_r[i_rel_data_slot] && !offered[i_rel_data_slot] &&
      !kept_r[i_rel_data_slot]);
  a_rel_old_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rel_valid && i_rel_old_vld |-> !free_r[i_rel_old_slot] && !offered[i_rel_old_slot] &&
      !pin_r[i_rel_old_slot] && (i_rel_old_slot != i_rel_data_slot));
  a_rfree_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rfree_valid |-> !free_r[i_rfree_slot] && !offered[i_rfree_slot] && !pin_r[i_rfree_slot] &&
      rd_held_r != '0);
  a_frees_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      free_set
  ) == (32'(rel_data_ret) + 32'(i_rel_valid && i_rel_old_vld) + 32'(i_rfree_valid) +
        32'(unpin_ret) + 32'(old_offer_return) + 32'(read_offer_return)));

  // pins: a pin names a slot that a tracker holds, never meets the release of its slot, and
  // is let go once; a pinned slot is held, never free or offered, and a kept slot is pinned
  a_pin_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pin_valid |-> !free_r[i_pin_slot] && !offered[i_pin_slot] && !kept_r[i_pin_slot]);
  a_pin_not_rel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pin_valid && i_rel_valid |-> (i_pin_slot != i_rel_data_slot) &&
      !(i_rel_old_vld && (i_pin_slot == i_rel_old_slot)));
  // the tracker of a pinned slot posts no earlier than the pin's cycle and is released two
  // cycles after its post at the earliest, so not in the cycle after the pin either
  a_pin_rel_later :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pin_valid |=> !(i_rel_valid && (i_rel_data_slot == $past(
      i_pin_slot
  ))));
  a_unpin_pinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unpin_valid |-> pin_r[i_unpin_slot]);
  a_pin_unpin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pin_valid && i_unpin_valid |-> i_pin_slot != i_unpin_slot);
  a_unpin_rfree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_unpin_valid && i_rfree_valid));
  a_pinned_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pin_r & (free_r | offered)) == '0);
  // every read entry pins at most one slot, so a slot whose unpin is lost shows here
  a_pins_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(pin_r) <= NUM_RD);
  a_kept_pinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (kept_r & ~pin_r) == '0);
  a_pinned_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_ind_valid && pin_r[i_ind_slot]) && !(i_wseg_valid && pin_r[i_wseg_slot]));

  a_read_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_held_r <= RD_MAX);
  a_oslot_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_oslot_take |-> free_cnt_r > OLD_MIN);
  a_wslot_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wslot_take |-> free_cnt_r > DATA_MIN);
  a_rslot_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rslot_take |-> free_cnt_r > READ_MIN);

  // a take always loads a new offer
  a_wtake_reload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wslot_take |-> data_offer_load);
  a_otake_reload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_oslot_take |-> old_offer_load);
  a_rtake_reload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rslot_take |-> read_offer_load);

  // writes and reads of held slots only
  a_ind_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ind_valid |-> !free_r[i_ind_slot] && !offered[i_ind_slot]);
  a_wseg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wseg_wr |-> !free_r[i_wseg_slot] && !offered[i_wseg_slot]);
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_en |-> !free_r[rd_slot] && !offered[rd_slot]);

  // port arbitration
  a_read_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({gnt_snp, gnt_cq, gnt_r}));
  a_snoop_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sbuf_req |-> gnt_snp);
  a_write_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ind_valid && wseg_wr));
  a_wseg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wseg_valid && !o_wseg_ready |=> i_wseg_valid && $stable(
      {i_wseg_slot, i_wseg_mask, i_wseg_poison, i_wseg_data}
  ));
  a_cbuf_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cbuf_req && !o_cbuf_gnt |=> i_cbuf_req && $stable(
      i_cbuf_slot
  ));
  a_rbuf_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rbuf_req && !o_rbuf_gnt |=> i_rbuf_req && $stable(
      i_rbuf_slot
  ));
  a_age_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_age_r <= AGE_MAX);

  // pacing of partial segments
  a_pace_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pace_hold_r == (pace_debt_r > PACE_MAX));
  a_pace_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pace_debt_r <= PACE_MAX + 1'b1);
  a_pace_partial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pace_wr |-> pace_debt_r <= PACE_MAX);
  a_pace_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pace_hold_r |=> !pace_hold_r);
  a_pace_full_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wseg_valid && !wseg_partial |-> o_wseg_ready == !i_ind_valid);

endmodule
