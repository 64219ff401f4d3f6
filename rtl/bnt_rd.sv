module bnt_rd
  import bnt_pkg::*;
#(
    parameter  int NTRK  = NUM_TRK,
    localparam int TW    = $clog2(NTRK),
    localparam int CNT_W = $clog2(NUM_RD + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // read lines, in ar order
    input  logic               i_rline_valid,
    output logic               o_rline_ready,
    input  logic [LADDR_W-1:0] i_rline_laddr,
    output logic               o_rdat_valid,
    input  logic               i_rdat_ready,
    output logic [ DATA_W-1:0] o_rdat_data,
    output logic               o_rdat_poison,

    // tracker lookup
    output logic               o_rlook_valid,
    input  logic               i_rlook_ready,
    output logic [LADDR_W-1:0] o_rlook_laddr,
    input  logic               i_rlook_done,
    input  logic               i_rlook_hit,
    input  logic [     TW-1:0] i_rlook_idx,
    input  trk_t               i_trk        [NTRK],
    input  logic               i_post_valid,

    // slot pins
    output logic              o_pin_valid,
    output logic [SLOT_W-1:0] o_pin_slot,
    output logic              o_unpin_valid,
    output logic [SLOT_W-1:0] o_unpin_slot,

    // read slots and buffer reads
    input  logic              i_rslot_vld,
    input  logic [SLOT_W-1:0] i_rslot_idx,
    output logic              o_rslot_take,
    output logic              o_rfree_valid,
    output logic [SLOT_W-1:0] o_rfree_slot,
    output logic              o_rbuf_req,
    output logic [SLOT_W-1:0] o_rbuf_slot,
    input  logic              i_rbuf_gnt,
    input  logic [DATA_W-1:0] i_buf_rdata,
    input  logic              i_buf_rpoison,

    // rd_once requests
    output logic               o_rdreq_valid,
    input  logic               i_rdreq_ready,
    output logic [   RD_W-1:0] o_rdreq_entry,
    output logic [LADDR_W-1:0] o_rdreq_laddr,
    output logic [  CNT_W-1:0] o_rdreq_queue,
    output logic               o_rdreq_more,
    output logic [ NUM_RD-1:0] o_rd_wait,
    output logic [ SLOT_W-1:0] o_rd_slot    [NUM_RD],
    input  logic               i_rdd_valid,
    input  logic [   RD_W-1:0] i_rdd_entry,
    input  logic               i_rdd_poison,

    // counters
    output logic o_rd_home_ev,
    output logic o_rd_buf_ev
);

  localparam logic [CNT_W-1:0] ENTRY_MAX = CNT_W'(NUM_RD);

  // lookups in flight between request and result
  localparam int LOOK_DEPTH = 4;
  localparam int LOOK_CNT_W = $clog2(LOOK_DEPTH + 1);

  // three output entries let a read issue every cycle on registered credit
  localparam int OUT_DEPTH = 3;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int OUT_W = DATA_W + 1;

  if (NUM_RD != (1 << RD_W)) begin : g_param_check
    $error("bnt_rd: the entry ring needs a power-of-two entry count");
  end

  typedef enum logic [2:0] {
    ENT_FREE      = 3'd0,
    ENT_LOOK      = 3'd1,
    ENT_LOOKING   = 3'd2,
    ENT_POST_WAIT = 3'd3,
    ENT_NEED      = 3'd4,
    ENT_SENDING   = 3'd5,
    ENT_HOME      = 3'd6,
    ENT_READY     = 3'd7
  } ent_state_e;

  // oldest set bit of vec, counting from the ring head
  function automatic logic [RD_W-1:0] oldest(input logic [NUM_RD-1:0] vec,
                                             input logic [RD_W-1:0] head);
    logic [RD_W-1:0] offset;
    offset = '0;
    for (int e = NUM_RD - 1; e >= 0; e--) begin
      if (vec[head+RD_W'(e)]) begin
        offset = RD_W'(e);
      end
    end
    return head + offset;
  endfunction

  // entries
  ent_state_e                  state_r           [NUM_RD];
  ent_state_e                  state_nxt         [NUM_RD];
  logic       [   LADDR_W-1:0] laddr_r           [NUM_RD];
  logic       [    SLOT_W-1:0] slot_r            [NUM_RD];
  logic       [        TW-1:0] trk_r             [NUM_RD];
  logic                        from_buf_r        [NUM_RD];
  logic                        poison_r          [NUM_RD];
  logic       [      RD_W-1:0] head_r;
  logic       [      RD_W-1:0] tail_r;
  logic       [     CNT_W-1:0] count_r;

  logic       [    NUM_RD-1:0] look_vec;
  logic       [      RD_W-1:0] look_pick;

  logic                        alloc;

  // lookup request and results
  logic                        look_vld_r;
  logic       [      RD_W-1:0] look_entry_r;
  logic       [   LADDR_W-1:0] look_laddr_r;
  logic                        look_load;
  logic                        look_go;
  logic                        pend_valid;
  logic       [      RD_W-1:0] pend_entry;
  logic       [LOOK_CNT_W-1:0] pend_count;
  logic       [      NTRK-1:0] buf_vec;
  logic       [      NTRK-1:0] wait_vec;
  logic       [      NTRK-1:0] gone_vec;
  logic                        hit_buf;
  logic                        hit_wait;

  // rd_once request
  logic                        req_vld_r;
  logic       [      RD_W-1:0] req_entry_r;
  logic       [   LADDR_W-1:0] req_laddr_r;
  logic                        req_load;
  logic                        req_go;
  logic                        need_enter;
  logic                        need_valid;
  logic       [      RD_W-1:0] need_pick;
  logic       [     CNT_W-1:0] need_count;
  logic                        need_room;
  logic                        unused_need_full;
  logic                        unused_need_empty;

  // head read
  logic                        head_read;
  logic                        head_gnt;
  logic                        out_credit;
  logic                        got_vld_r;
  logic                        got_buf_r;
  logic                        got_poison_r;
  logic       [    SLOT_W-1:0] got_slot_r;
  logic       [ OUT_CNT_W-1:0] out_count;
  logic       [     OUT_W-1:0] out_data;
  logic                        home_ev_r;
  logic                        pin_shared;
  logic                        look_room;
  logic                        unused_look_full;
  logic                        unused_look_empty;
  logic                        unused_out_ready;
  logic                        unused_out_full;
  logic                        unused_out_empty;

  // allocation in ar order
  assign o_rline_ready = (count_r != ENTRY_MAX);
  assign alloc = i_rline_valid && o_rline_ready;

  always_comb begin
    for (int e = 0; e < NUM_RD; e++) begin
      look_vec[e] = (state_r[e] == ENT_LOOK);
    end
  end

  assign look_pick = oldest(look_vec, head_r);

  // lookup request
  assign look_go = look_vld_r && i_rlook_ready;
  assign look_load = (!look_vld_r || i_rlook_ready) && (|look_vec) &&
      ((32'(pend_count) + 32'(look_vld_r)) < LOOK_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_vld_r <= 1'b0;
    end else if (look_load) begin
      look_vld_r <= 1'b1;
    end else if (look_go) begin
      look_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_load) begin
      look_entry_r <= look_pick;
      look_laddr_r <= laddr_r[look_pick];
    end
  end

  assign o_rlook_valid = look_vld_r;
  assign o_rlook_laddr = look_laddr_r;

  bnt_fifo #(
      .WIDTH(RD_W),
      .DEPTH(LOOK_DEPTH)
  ) u_look_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (look_go),
      .o_in_ready (look_room),
      .i_in_data  (look_entry_r),
      .o_out_valid(pend_valid),
      .i_out_ready(i_rlook_done),
      .o_out_data (pend_entry),
      .o_count    (pend_count),
      .o_full     (unused_look_full),
      .o_empty    (unused_look_empty)
  );

  // lookup result against live tracker state
  always_comb begin
    for (int t = 0; t < NTRK; t++) begin
      buf_vec[t]  = i_trk[t].act && i_trk[t].committed && !i_trk[t].posted && i_trk[t].full;
      wait_vec[t] = i_trk[t].act && i_trk[t].committed && !i_trk[t].posted && !i_trk[t].full;
      gone_vec[t] = !i_trk[t].act || i_trk[t].posted;
    end
  end

  assign hit_buf = i_rlook_hit && buf_vec[i_rlook_idx];
  assign hit_wait = i_rlook_hit && wait_vec[i_rlook_idx];

  // a copy pins the line's data slot, not the tracker, so the tracker is released at its
  // post as usual and a later write of the line never waits for R
  assign o_pin_valid = i_rlook_done && hit_buf;
  assign o_pin_slot = i_trk[i_rlook_idx].data_slot;

  // lines leave ENT_NEED in the order they entered it, not in ar order. A line whose
  // awaited tracker posts looks up again and can enter after younger lines, and it must not
  // take the place of a line that a read turn in bnt_req has already counted
  assign need_enter = i_rlook_done && !hit_buf && !hit_wait;

  bnt_fifo #(
      .WIDTH(RD_W),
      .DEPTH(NUM_RD)
  ) u_need_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (need_enter),
      .o_in_ready (need_room),
      .i_in_data  (pend_entry),
      .o_out_valid(need_valid),
      .i_out_ready(req_load),
      .o_out_data (need_pick),
      .o_count    (need_count),
      .o_full     (unused_need_full),
      .o_empty    (unused_need_empty)
  );

  // rd_once request, slot taken as it loads
  assign req_go = req_vld_r && i_rdreq_ready;
  assign req_load = (!req_vld_r || i_rdreq_ready) && need_valid && i_rslot_vld;
  assign o_rslot_take = req_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_vld_r <= 1'b0;
    end else if (req_load) begin
      req_vld_r <= 1'b1;
    end else if (req_go) begin
      req_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_entry_r <= need_pick;
      req_laddr_r <= laddr_r[need_pick];
    end
  end

  assign o_rdreq_valid = req_vld_r;
  assign o_rdreq_entry = req_entry_r;
  assign o_rdreq_laddr = req_laddr_r;

  // lines waiting behind the presented one
  assign o_rdreq_queue = need_count;
  assign o_rdreq_more = need_valid && i_rslot_vld;

  // head of order reads the buffer
  assign out_credit = (32'(out_count) + 32'(got_vld_r)) < OUT_DEPTH;
  assign head_read = (state_r[head_r] == ENT_READY) && out_credit;
  assign head_gnt = head_read && i_rbuf_gnt;
  assign o_rbuf_req = head_read;
  assign o_rbuf_slot = slot_r[head_r];

  // entry states
  always_comb begin
    for (int e = 0; e < NUM_RD; e++) begin
      state_nxt[e] = state_r[e];
      case (state_r[e])
        ENT_FREE: begin
          if (alloc && (tail_r == RD_W'(e))) begin
            state_nxt[e] = ENT_LOOK;
          end
        end
        ENT_LOOK: begin
          if (look_load && (look_pick == RD_W'(e))) begin
            state_nxt[e] = ENT_LOOKING;
          end
        end
        ENT_LOOKING: begin
          if (i_rlook_done && (pend_entry == RD_W'(e))) begin
            if (hit_buf) begin
              state_nxt[e] = ENT_READY;
            end else if (hit_wait) begin
              state_nxt[e] = i_post_valid ? ENT_LOOK : ENT_POST_WAIT;
            end else begin
              state_nxt[e] = ENT_NEED;
            end
          end
        end
        // only the awaited tracker's own post wakes the entry, so that a waiting
        // read does not take a lookup on every post at line rate
        ENT_POST_WAIT: begin
          if (gone_vec[trk_r[e]]) begin
            state_nxt[e] = ENT_LOOK;
          end
        end
        ENT_NEED: begin
          if (req_load && (need_pick == RD_W'(e))) begin
            state_nxt[e] = ENT_SENDING;
          end
        end
        ENT_SENDING: begin
          if (req_go && (req_entry_r == RD_W'(e))) begin
            state_nxt[e] = ENT_HOME;
          end
        end
        ENT_HOME: begin
          if (i_rdd_valid && (i_rdd_entry == RD_W'(e))) begin
            state_nxt[e] = ENT_READY;
          end
        end
        ENT_READY: begin
          if (head_gnt && (head_r == RD_W'(e))) begin
            state_nxt[e] = ENT_FREE;
          end
        end
        default: begin
          state_nxt[e] = ENT_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_RD; e++) begin
        state_r[e] <= ENT_FREE;
      end
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      for (int e = 0; e < NUM_RD; e++) begin
        state_r[e] <= state_nxt[e];
      end
      if (alloc) begin
        tail_r <= tail_r + 1'b1;
      end
      if (head_gnt) begin
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + CNT_W'(alloc) - CNT_W'(head_gnt);
    end
  end

  // entry payload
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_RD; e++) begin
      if (alloc && (tail_r == RD_W'(e))) begin
        laddr_r[e] <= i_rline_laddr;
      end
      if (i_rlook_done && (pend_entry == RD_W'(e))) begin
        trk_r[e] <= i_rlook_idx;
      end
      if (i_rlook_done && hit_buf && (pend_entry == RD_W'(e))) begin
        slot_r[e]     <= o_pin_slot;
        from_buf_r[e] <= 1'b1;
        poison_r[e]   <= 1'b0;
      end
      if (req_load && (need_pick == RD_W'(e))) begin
        slot_r[e]     <= i_rslot_idx;
        from_buf_r[e] <= 1'b0;
      end
      if (i_rdd_valid && (i_rdd_entry == RD_W'(e))) begin
        poison_r[e] <= i_rdd_poison;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_RD; e++) begin
      o_rd_wait[e] = (state_r[e] == ENT_HOME);
      o_rd_slot[e] = slot_r[e];
    end
  end

  // line read out, then its read slot or its pin is let go
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      got_vld_r <= 1'b0;
      home_ev_r <= 1'b0;
    end else begin
      got_vld_r <= head_gnt;
      home_ev_r <= req_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_gnt) begin
      got_buf_r    <= from_buf_r[head_r];
      got_poison_r <= poison_r[head_r];
      got_slot_r   <= slot_r[head_r];
    end
  end

  // a slot pinned by several entries is let go by the last of them. Slots are compared, not
  // trackers: a tracker index is reused after its release, and a pinned slot is not.
  always_comb begin
    pin_shared = o_pin_valid && (o_pin_slot == got_slot_r);
    for (int e = 0; e < NUM_RD; e++) begin
      if ((state_r[e] == ENT_READY) && from_buf_r[e] && (slot_r[e] == got_slot_r)) begin
        pin_shared = 1'b1;
      end
    end
  end

  assign o_unpin_valid = got_vld_r && got_buf_r && !pin_shared;
  assign o_unpin_slot  = got_slot_r;
  assign o_rfree_valid = got_vld_r && !got_buf_r;
  assign o_rfree_slot  = got_slot_r;

  bnt_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (got_vld_r),
      .o_in_ready (unused_out_ready),
      .i_in_data  ({i_buf_rpoison || got_poison_r, i_buf_rdata}),
      .o_out_valid(o_rdat_valid),
      .i_out_ready(i_rdat_ready),
      .o_out_data (out_data),
      .o_count    (out_count),
      .o_full     (unused_out_full),
      .o_empty    (unused_out_empty)
  );

  assign o_rdat_poison = out_data[DATA_W];
  assign o_rdat_data   = out_data[DATA_W-1:0];

  // counters
  assign o_rd_home_ev  = home_ev_r;
  assign o_rd_buf_ev   = got_vld_r && got_buf_r;

  // unused tracker fields
  logic unused_trk;
  always_comb begin
    unused_trk = 1'b0;
    for (int t = 0; t < NTRK; t++) begin
      unused_trk = unused_trk ^ (^{i_trk[t].laddr, i_trk[t].chain, i_trk[t].burst,
          i_trk[t].relaxed, i_trk[t].stash, i_trk[t].core, i_trk[t].covered, i_trk[t].last,
          i_trk[t].tail, i_trk[t].wait_pred, i_trk[t].own, i_trk[t].need_d, i_trk[t].upg,
          i_trk[t].old_vld, i_trk[t].old_slot, i_trk[t].old_here, i_trk[t].data_done,
          i_trk[t].be_only, i_trk[t].wpoison, i_trk[t].opoison, i_trk[t].losses,
          i_trk[t].starved, i_trk[t].rereq_wait, i_trk[t].unlinked});
    end
  end

  // assertions
  logic [NUM_RD-1:0] slot_held;
  logic [NUM_RD-1:0] need_vec;

  always_comb begin
    for (int e = 0; e < NUM_RD; e++) begin
      need_vec[e] = (state_r[e] == ENT_NEED);
      slot_held[e] = ((state_r[e] == ENT_SENDING) || (state_r[e] == ENT_HOME) ||
          ((state_r[e] == ENT_READY) && !from_buf_r[e]));
    end
  end

  a_need_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(need_count) == $countones(need_vec));
  a_need_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) need_enter |-> need_room);
  a_need_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    need_valid |-> state_r[need_pick] == ENT_NEED);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= ENTRY_MAX);
  // entries and the slot being returned hold at most NUM_RD read slots, so the buffer's
  // own NUM_RD limit never holds back a line that has an entry
  a_read_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      slot_held
  ) + 32'(got_vld_r && !got_buf_r) <= NUM_RD);
  a_ring_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) RD_W'(count_r) == RD_W'(tail_r - head_r));
  a_look_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) look_go |-> look_room);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> state_r[tail_r] == ENT_FREE);
  a_look_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rlook_done |-> pend_valid && state_r[pend_entry] == ENT_LOOKING);
  a_rdd_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rdd_valid |-> state_r[i_rdd_entry] == ENT_HOME);
  a_slot_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rslot_take |-> i_rslot_vld);
  a_rline_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rline_valid && !o_rline_ready |=> i_rline_valid && $stable(
      i_rline_laddr
  ));
  a_rlook_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rlook_valid && !i_rlook_ready |=> o_rlook_valid && $stable(
      o_rlook_laddr
  ));
  a_rdreq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rdreq_valid && !i_rdreq_ready |=> o_rdreq_valid && $stable(
      o_rdreq_entry
  ) && $stable(
      o_rdreq_laddr
  ));
  a_rbuf_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rbuf_req && !i_rbuf_gnt |=> o_rbuf_req && $stable(
      o_rbuf_slot
  ));
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) got_vld_r |-> 32'(out_count) < OUT_DEPTH);
  // an entry holds a read slot or pins a data slot, and a pinned slot is never a read slot
  logic [NUM_RD-1:0] pin_held;
  logic              pin_read_clash;

  always_comb begin
    pin_read_clash = 1'b0;
    for (int e = 0; e < NUM_RD; e++) begin
      pin_held[e] = (state_r[e] == ENT_READY) && from_buf_r[e];
    end
    for (int e = 0; e < NUM_RD; e++) begin
      for (int f = 0; f < NUM_RD; f++) begin
        if (pin_held[e] && slot_held[f] && (slot_r[e] == slot_r[f])) begin
          pin_read_clash = 1'b1;
        end
      end
    end
  end

  a_pin_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pin_read_clash);

  // the slots left pinned are exactly those that an entry holds or that the line being read
  // out lets go, so an unpin is neither lost nor early
  logic [NUM_SLOT-1:0] pinned_r;
  logic [NUM_SLOT-1:0] pin_holders;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pinned_r <= '0;
    end else begin
      if (o_unpin_valid) begin
        pinned_r[o_unpin_slot] <= 1'b0;
      end
      if (o_pin_valid) begin
        pinned_r[o_pin_slot] <= 1'b1;
      end
    end
  end

  always_comb begin
    pin_holders = '0;
    for (int e = 0; e < NUM_RD; e++) begin
      if (pin_held[e]) begin
        pin_holders[slot_r[e]] = 1'b1;
      end
    end
    if (got_vld_r && got_buf_r) begin
      pin_holders[got_slot_r] = 1'b1;
    end
  end

  a_pins_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pinned_r == pin_holders);

endmodule
