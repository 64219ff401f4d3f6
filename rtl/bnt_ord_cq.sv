module bnt_ord_cq
  import bnt_pkg::*;
#(
    parameter int NTRK = NUM_TRK,
    parameter int CQD = CQ_DEPTH,
    localparam int TW = $clog2(NTRK),
    localparam int CNT_W = $clog2(CQD + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // tracker state
    input trk_t i_trk[NTRK],

    // commits into the queue
    input  logic             i_push,
    input  logic [   TW-1:0] i_push_idx,
    output logic [CNT_W-1:0] o_count,

    // cut-through, straight into the output register
    input logic              i_cut,
    input logic [    TW-1:0] i_cut_idx,
    input logic              i_cut_poison,
    input logic [DATA_W-1:0] i_cut_data,

    // buffer read
    output logic              o_cbuf_req,
    output logic [SLOT_W-1:0] o_cbuf_slot,
    input  logic              i_cbuf_gnt,
    input  logic [DATA_W-1:0] i_buf_rdata,
    input  logic [STRB_W-1:0] i_buf_rmask,

    // host write data channel
    output logic                  o_hp_wd_valid,
    input  logic                  i_hp_wd_ready,
    output wd_op_e                o_hp_wd_op,
    output logic   [HP_TAG_W-1:0] o_hp_wd_tag,
    output logic   [ LADDR_W-1:0] o_hp_wd_addr,
    output logic   [  STRB_W-1:0] o_hp_wd_be,
    output logic   [  CORE_W-1:0] o_hp_wd_core,
    output logic                  o_hp_wd_poison,
    output logic   [  DATA_W-1:0] o_hp_wd_data,

    // post events
    output logic               o_post_valid,
    output logic [     TW-1:0] o_post_idx,
    output logic [BURST_W-1:0] o_post_burst,
    output logic               o_stash_ev,
    output logic               o_poison_ev
);

  // queue entry: tag, data slot, old-data slot, merged, byte enables from the mask, poison, op
  localparam int ENTRY_W = TW + 2 * SLOT_W + 3 + $bits(wd_op_e);
  // line fields carried from the buffer read to the output register: burst, poison, op, core,
  // line address, tag
  localparam int META_W = BURST_W + 1 + $bits(wd_op_e) + CORE_W + LADDR_W + TW;
  localparam int LINE_W = META_W + STRB_W + DATA_W;
  // output register and two skid entries cover one buffer read in flight at line rate
  localparam int SKID_DEPTH = 2;
  localparam int STAGE_PLACES = SKID_DEPTH + 1;
  localparam int OCC_W = $clog2(STAGE_PLACES + 1);
  localparam int SKID_CNT_W = $clog2(SKID_DEPTH + 1);

  logic   [     CNT_W-1:0] count_r;
  logic                    post;

  // entry stage, the cycle after the commit
  logic                    ent_vld_r;
  logic   [        TW-1:0] ent_idx_r;
  logic                    ent_merged;
  logic                    ent_masked;
  logic                    ent_poison;
  wd_op_e                  ent_op;
  logic   [   ENTRY_W-1:0] ent_data;

  // queue
  logic                    q_valid;
  logic                    q_pop;
  logic   [   ENTRY_W-1:0] q_entry;
  logic                    q_ready;
  logic   [     CNT_W-1:0] unused_q_count;
  logic                    unused_q_full;
  logic                    unused_q_empty;

  // lookup stage, one or two buffer reads
  logic                    look_vld_r;
  logic   [        TW-1:0] look_idx_r;
  logic   [    SLOT_W-1:0] look_data_slot_r;
  logic   [    SLOT_W-1:0] look_old_slot_r;
  logic                    look_merged_r;
  logic                    look_masked_r;
  logic                    look_poison_r;
  wd_op_e                  look_op_r;
  logic                    look_second_r;
  logic                    cbuf_go;
  logic                    first_go;
  logic                    look_go;

  // first read of a merged line, held until the second
  logic                    hold_load_r;
  logic                    hold_vld_r;
  logic   [    DATA_W-1:0] hold_data_r;
  logic   [    STRB_W-1:0] hold_mask_r;

  // buffer read in flight
  logic                    read_vld_r;
  logic                    read_merged_r;
  logic                    read_masked_r;
  logic   [    META_W-1:0] read_meta_r;
  logic   [    DATA_W-1:0] read_data;
  logic   [    STRB_W-1:0] read_be;
  logic   [    LINE_W-1:0] read_line;

  // output stage
  logic                    skid_in;
  logic                    skid_valid;
  logic                    skid_pop;
  logic   [    LINE_W-1:0] skid_line;
  logic   [SKID_CNT_W-1:0] skid_count;
  logic                    unused_skid_ready;
  logic                    unused_skid_full;
  logic                    unused_skid_empty;
  logic   [     OCC_W-1:0] occupied;
  logic                    out_load;
  logic   [    LINE_W-1:0] out_line;
  wd_op_e                  cut_op;
  logic   [    LINE_W-1:0] cut_line;

  logic                    out_vld_r;
  wd_op_e                  out_op_r;
  logic   [        TW-1:0] out_tag_r;
  logic   [   LADDR_W-1:0] out_addr_r;
  logic   [    STRB_W-1:0] out_be_r;
  logic   [    CORE_W-1:0] out_core_r;
  logic                    out_poison_r;
  logic   [    DATA_W-1:0] out_data_r;
  logic   [   BURST_W-1:0] out_burst_r;

  // lines committed and not posted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if ((i_push || i_cut) && !post) begin
      count_r <= count_r + 1'b1;
    end else if (!(i_push || i_cut) && post) begin
      count_r <= count_r - 1'b1;
    end
  end

  assign o_count = count_r;

  // entry stage
  // The tracker fields are read from a registered index, the cycle after the commit, so the
  // 128-way select stays off the commit path and off the queue head. A committed line takes
  // no grant and no loss, so the fields no longer change.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ent_vld_r <= 1'b0;
    end else begin
      ent_vld_r <= i_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      ent_idx_r <= i_push_idx;
    end
  end

  // a starved line is never merged and goes out with its byte enables
  assign ent_merged = i_trk[ent_idx_r].need_d && i_trk[ent_idx_r].old_here &&
      !i_trk[ent_idx_r].full && !i_trk[ent_idx_r].be_only && !i_trk[ent_idx_r].starved;
  assign ent_masked = !i_trk[ent_idx_r].full && !ent_merged;
  assign ent_poison = i_trk[ent_idx_r].wpoison || (ent_merged && i_trk[ent_idx_r].opoison);
  assign ent_op = (i_trk[ent_idx_r].stash && (i_trk[ent_idx_r].full || ent_merged) &&
                   !ent_poison && !i_trk[ent_idx_r].be_only) ? WD_WR_STASH : WD_WB;
  assign ent_data = {
    ent_idx_r,
    i_trk[ent_idx_r].data_slot,
    i_trk[ent_idx_r].old_slot,
    ent_merged,
    ent_masked,
    ent_poison,
    ent_op
  };

  // commit queue
  bnt_fifo #(
      .WIDTH          (ENTRY_W),
      .DEPTH          (CQD),
      .CHECK_IN_STABLE(1'b0)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (ent_vld_r),
      .o_in_ready (q_ready),
      .i_in_data  (ent_data),
      .o_out_valid(q_valid),
      .i_out_ready(q_pop),
      .o_out_data (q_entry),
      .o_count    (unused_q_count),
      .o_full     (unused_q_full),
      .o_empty    (unused_q_empty)
  );

  // lookup stage
  assign q_pop = q_valid && (!look_vld_r || look_go);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_vld_r <= 1'b0;
    end else if (!look_vld_r || look_go) begin
      look_vld_r <= q_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_pop) begin
      {look_idx_r, look_data_slot_r, look_old_slot_r, look_merged_r, look_masked_r, look_poison_r,
       look_op_r} <= q_entry;
    end
  end

  // a merged line reads its data slot with the mask first, then its old-data slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_second_r <= 1'b0;
    end else if (first_go) begin
      look_second_r <= 1'b1;
    end else if (look_go) begin
      look_second_r <= 1'b0;
    end
  end

  // buffer read once the output stage has a place for the data
  assign occupied = OCC_W'(out_vld_r) + OCC_W'(skid_count) + OCC_W'(read_vld_r);
  assign o_cbuf_req = look_vld_r && (occupied < OCC_W'(STAGE_PLACES));
  assign o_cbuf_slot = look_second_r ? look_old_slot_r : look_data_slot_r;
  assign cbuf_go = o_cbuf_req && i_cbuf_gnt;
  assign first_go = cbuf_go && look_merged_r && !look_second_r;
  assign look_go = cbuf_go && !first_go;

  // hold register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_load_r <= 1'b0;
      hold_vld_r  <= 1'b0;
    end else begin
      hold_load_r <= first_go;
      if (hold_load_r) begin
        hold_vld_r <= 1'b1;
      end else if (read_vld_r && read_merged_r) begin
        hold_vld_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_load_r) begin
      hold_data_r <= i_buf_rdata;
      hold_mask_r <= i_buf_rmask;
    end
  end

  // line read, the last read of each line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_vld_r <= 1'b0;
    end else begin
      read_vld_r <= look_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_go) begin
      read_merged_r <= look_merged_r;
      read_masked_r <= look_masked_r;
      read_meta_r <= {
        i_trk[look_idx_r].burst,
        look_poison_r,
        look_op_r,
        i_trk[look_idx_r].core,
        i_trk[look_idx_r].laddr,
        look_idx_r
      };
    end
  end

  // per-byte merge, the device's bytes from the data slot and the rest from the old data
  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      read_data[8*b+:8] = (read_merged_r && hold_mask_r[b]) ? hold_data_r[8*b+:8] :
          i_buf_rdata[8*b+:8];
    end
  end

  assign read_be = read_masked_r ? i_buf_rmask : {STRB_W{1'b1}};
  assign read_line = {read_meta_r, read_be, read_data};

  // skid entries
  assign post = out_vld_r && i_hp_wd_ready;
  assign out_load = !out_vld_r || post;
  assign skid_in = read_vld_r && (skid_valid || !out_load);
  assign skid_pop = skid_valid && out_load;

  bnt_fifo #(
      .WIDTH          (LINE_W),
      .DEPTH          (SKID_DEPTH),
      .CHECK_IN_STABLE(1'b0)
  ) u_skid (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (skid_in),
      .o_in_ready (unused_skid_ready),
      .i_in_data  (read_line),
      .o_out_valid(skid_valid),
      .i_out_ready(skid_pop),
      .o_out_data (skid_line),
      .o_count    (skid_count),
      .o_full     (unused_skid_full),
      .o_empty    (unused_skid_empty)
  );

  // cut-through line from the segment bus
  assign cut_op = (i_trk[i_cut_idx].stash && !i_cut_poison) ? WD_WR_STASH : WD_WB;
  assign cut_line = {
    i_trk[i_cut_idx].burst,
    i_cut_poison,
    cut_op,
    i_trk[i_cut_idx].core,
    i_trk[i_cut_idx].laddr,
    i_cut_idx,
    {STRB_W{1'b1}},
    i_cut_data
  };

  always_comb begin
    if (i_cut) begin
      out_line = cut_line;
    end else if (skid_valid) begin
      out_line = skid_line;
    end else begin
      out_line = read_line;
    end
  end

  // output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_vld_r <= 1'b0;
    end else if (out_load) begin
      out_vld_r <= i_cut || skid_valid || read_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      {out_burst_r, out_poison_r, out_op_r, out_core_r, out_addr_r, out_tag_r, out_be_r,
       out_data_r} <= out_line;
    end
  end

  assign o_hp_wd_valid  = out_vld_r;
  assign o_hp_wd_op     = out_op_r;
  assign o_hp_wd_tag    = HP_TAG_W'(out_tag_r);
  assign o_hp_wd_addr   = out_addr_r;
  assign o_hp_wd_be     = out_be_r;
  assign o_hp_wd_core   = out_core_r;
  assign o_hp_wd_poison = out_poison_r;
  assign o_hp_wd_data   = out_data_r;

  // post
  assign o_post_valid   = post;
  assign o_post_idx     = out_tag_r;
  assign o_post_burst   = out_burst_r;
  assign o_stash_ev     = post && (out_op_r == WD_WR_STASH);
  assign o_poison_ev    = post && out_poison_r;

  // queue bounds
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(CQD));
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r < CNT_W'(CQD));
  a_push_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && i_cut));
  a_cut_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cut |-> count_r == '0);
  a_cut_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cut |-> !ent_vld_r && !look_vld_r && !hold_vld_r && !read_vld_r);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ent_vld_r |-> q_ready);
  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_in |-> skid_count < SKID_CNT_W'(SKID_DEPTH));
  a_post_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) post |-> count_r != '0);

  // output register holds until taken
  a_wd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_hp_wd_valid && !i_hp_wd_ready |=> o_hp_wd_valid && $stable(
      {o_hp_wd_op, o_hp_wd_tag, o_hp_wd_addr, o_hp_wd_be, o_hp_wd_core, o_hp_wd_poison, o_hp_wd_data}
  ));

  // buffer reads
  a_cbuf_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_cbuf_req && !i_cbuf_gnt |=> o_cbuf_req && $stable(
      o_cbuf_slot
  ));
  a_second_merged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    look_second_r |-> look_vld_r && look_merged_r);
  a_second_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && first_go |=> look_second_r);

  // the first read is held until the second arrives
  a_hold_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_load_r |-> !hold_vld_r);
  a_hold_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && hold_vld_r && !(read_vld_r && read_merged_r) |=> hold_vld_r && $stable(
      {hold_data_r, hold_mask_r}
  ));
  a_merge_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_vld_r && read_merged_r |-> hold_vld_r);
  a_plain_unheld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_vld_r && !read_merged_r |-> !hold_vld_r && !hold_load_r);

endmodule
