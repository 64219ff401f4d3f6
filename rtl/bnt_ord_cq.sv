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

  // line fields carried from lookup to the output register
  localparam int META_W = TW + LADDR_W + CORE_W + BURST_W + 2;
  localparam int LINE_W = META_W + STRB_W + DATA_W;
  // output register and two skid entries cover one buffer read in flight at line rate
  localparam int STAGE_PLACES = 3;
  localparam int OCC_W = 2;
  localparam int SKID_CNT_W = 2;

  logic   [     CNT_W-1:0] count_r;
  logic                    post;

  // queue
  logic                    q_valid;
  logic                    q_pop;
  logic   [        TW-1:0] q_idx;
  logic   [     CNT_W-1:0] unused_q_count;
  logic                    unused_q_ready;
  logic                    unused_q_full;
  logic                    unused_q_empty;

  // lookup stage
  logic                    look_vld_r;
  logic   [    SLOT_W-1:0] look_slot_r;
  logic                    look_be_only_r;
  logic   [    META_W-1:0] look_meta_r;
  logic                    look_go;
  logic                    q_poison;
  wd_op_e                  q_op;

  // buffer read in flight
  logic                    read_vld_r;
  logic                    read_be_only_r;
  logic   [    META_W-1:0] read_meta_r;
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

  // commit queue
  bnt_fifo #(
      .WIDTH          (TW),
      .DEPTH          (CQD),
      .CHECK_IN_STABLE(1'b0)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (i_push),
      .o_in_ready (unused_q_ready),
      .i_in_data  (i_push_idx),
      .o_out_valid(q_valid),
      .i_out_ready(q_pop),
      .o_out_data (q_idx),
      .o_count    (unused_q_count),
      .o_full     (unused_q_full),
      .o_empty    (unused_q_empty)
  );

  // lookup of the queue head
  assign q_poison = i_trk[q_idx].wpoison || (i_trk[q_idx].merged && i_trk[q_idx].opoison);
  assign q_op = (i_trk[q_idx].stash && (i_trk[q_idx].full || i_trk[q_idx].merged) && !q_poison && !i_trk[q_idx].be_only) ?
      WD_WR_STASH : WD_WB;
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
      look_slot_r <= i_trk[q_idx].data_slot;
      look_be_only_r <= i_trk[q_idx].be_only;
      look_meta_r <= {
        i_trk[q_idx].burst, q_poison, q_op, i_trk[q_idx].core, i_trk[q_idx].laddr, q_idx
      };
    end
  end

  // buffer read once the output stage has a place for the data
  assign occupied = OCC_W'(out_vld_r) + OCC_W'(skid_count) + OCC_W'(read_vld_r);
  assign o_cbuf_req = look_vld_r && (occupied < OCC_W'(STAGE_PLACES));
  assign o_cbuf_slot = look_slot_r;
  assign look_go = o_cbuf_req && i_cbuf_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_vld_r <= 1'b0;
    end else begin
      read_vld_r <= look_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (look_go) begin
      read_be_only_r <= look_be_only_r;
      read_meta_r <= look_meta_r;
    end
  end

  assign read_line = {read_meta_r, read_be_only_r ? i_buf_rmask : {STRB_W{1'b1}}, i_buf_rdata};

  // skid entries
  assign post = out_vld_r && i_hp_wd_ready;
  assign out_load = !out_vld_r || post;
  assign skid_in = read_vld_r && (skid_valid || !out_load);
  assign skid_pop = skid_valid && out_load;

  bnt_fifo #(
      .WIDTH          (LINE_W),
      .DEPTH          (2),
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
  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_in |-> skid_count < 2'd2);
  a_post_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) post |-> count_r != '0);

  // output register holds until taken
  a_wd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_hp_wd_valid && !i_hp_wd_ready |=> o_hp_wd_valid && $stable(
      {o_hp_wd_op, o_hp_wd_tag, o_hp_wd_addr, o_hp_wd_be, o_hp_wd_core, o_hp_wd_poison, o_hp_wd_data}
  ));

endmodule
