module bnt_axi_rpath
  import bnt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,

    // ar
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [  ID_W-1:0] i_arid,
    input  logic [ADDR_W-1:0] i_araddr,
    input  logic [ LEN_W-1:0] i_arlen,
    input  logic [       2:0] i_arsize,
    input  logic [       1:0] i_arburst,

    // earlier writes of the same id
    input logic [NUM_BURST-1:0] i_ar_wait,
    input logic [NUM_BURST-1:0] i_ucmt,

    // read lines
    output logic               o_rline_valid,
    input  logic               i_rline_ready,
    output logic [LADDR_W-1:0] o_rline_laddr,
    input  logic               i_rdat_valid,
    output logic               o_rdat_ready,
    input  logic [ DATA_W-1:0] i_rdat_data,
    input  logic               i_rdat_poison,

    // r
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [  ID_W-1:0] o_rid,
    output logic [DATA_W-1:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast,

    output logic o_rerr_ev
);

  localparam int ARQ_DEPTH = 4;
  localparam int ARQ_PTR_W = $clog2(ARQ_DEPTH);
  localparam int ARQ_CNT_W = $clog2(ARQ_DEPTH + 1);
  localparam logic [ARQ_CNT_W-1:0] ARQ_FULL = ARQ_CNT_W'(ARQ_DEPTH);
  localparam int RLQ_DEPTH = 2 * NUM_RD;
  localparam int RLQ_W = ID_W + LEN_W + 1;
  localparam int RLQ_CNT_W = $clog2(RLQ_DEPTH + 1);

  // ar queue
  logic [ADDR_W-1:0] arq_addr_r[ARQ_DEPTH];
  logic [LEN_W-1:0] arq_len_r[ARQ_DEPTH];
  logic [SIZE_W-1:0] arq_size_r[ARQ_DEPTH];
  logic [BURST_TYPE_W-1:0] arq_burst_r[ARQ_DEPTH];
  logic [ID_W-1:0] arq_id_r[ARQ_DEPTH];
  logic [NUM_BURST-1:0] arq_wait_r[ARQ_DEPTH];
  logic [ARQ_PTR_W-1:0] arq_wptr_r;
  logic [ARQ_PTR_W-1:0] arq_rptr_r;
  logic [ARQ_CNT_W-1:0] arq_cnt_r;
  logic ar_take;
  logic arq_go;
  logic arq_pop;

  // line splitter
  logic split_ready;
  logic seg_valid;
  logic seg_ready;
  logic [LADDR_W-1:0] seg_laddr;
  logic [LEN_W-1:0] seg_beats;
  logic unused_seg_covered;
  logic seg_last;
  logic [ID_W-1:0] seg_id;

  // line queue
  logic rlq_in_ready;
  logic rlq_valid;
  logic rlq_pop;
  logic [RLQ_W-1:0] rlq_data;
  logic [RLQ_CNT_W-1:0] unused_rlq_count;
  logic unused_rlq_full;
  logic unused_rlq_empty;
  logic [ID_W-1:0] rlq_id;
  logic [LEN_W-1:0] rlq_beats;
  logic rlq_last;

  // r beats
  logic [LEN_W-1:0] rbeat_r;
  logic line_end;
  logic r_load;
  logic beat_go;
  logic rvalid_r;
  logic [ID_W-1:0] rid_r;
  logic [DATA_W-1:0] rdata_r;
  logic rpoison_r;
  logic rlast_r;

  // ar acceptance
  assign o_arready = i_active && (arq_cnt_r != ARQ_FULL);
  assign ar_take = i_arvalid && o_arready;

  // head leaves once every earlier same-id write has committed
  assign arq_go = (arq_cnt_r != '0) && ((arq_wait_r[arq_rptr_r] & i_ucmt) == '0);
  assign arq_pop = arq_go && split_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arq_wptr_r <= '0;
      arq_rptr_r <= '0;
      arq_cnt_r  <= '0;
      for (int e = 0; e < ARQ_DEPTH; e++) begin
        arq_wait_r[e] <= '0;
      end
    end else begin
      if (ar_take) begin
        arq_wptr_r <= arq_wptr_r + 1'b1;
      end
      if (arq_pop) begin
        arq_rptr_r <= arq_rptr_r + 1'b1;
      end
      if (ar_take && !arq_pop) begin
        arq_cnt_r <= arq_cnt_r + 1'b1;
      end else if (arq_pop && !ar_take) begin
        arq_cnt_r <= arq_cnt_r - 1'b1;
      end
      for (int e = 0; e < ARQ_DEPTH; e++) begin
        if (ar_take && (arq_wptr_r == ARQ_PTR_W'(e))) begin
          arq_wait_r[e] <= i_ar_wait;
        end else begin
          arq_wait_r[e] <= arq_wait_r[e] & i_ucmt;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      arq_addr_r[arq_wptr_r] <= i_araddr;
      arq_len_r[arq_wptr_r] <= i_arlen;
      arq_size_r[arq_wptr_r] <= i_arsize;
      arq_burst_r[arq_wptr_r] <= i_arburst;
      arq_id_r[arq_wptr_r] <= i_arid;
    end
  end

  // one line request per run of beats on one line
  bnt_axi_split #(
      .TAG_W (ID_W),
      .BEAT_W(LEN_W)
  ) u_split (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_burst_valid(arq_go),
      .o_burst_ready(split_ready),
      .i_burst_addr (arq_addr_r[arq_rptr_r]),
      .i_burst_len  (arq_len_r[arq_rptr_r]),
      .i_burst_size (arq_size_r[arq_rptr_r]),
      .i_burst_type (arq_burst_r[arq_rptr_r]),
      .i_burst_tag  (arq_id_r[arq_rptr_r]),
      .o_seg_valid  (seg_valid),
      .i_seg_ready  (seg_ready),
      .o_seg_laddr  (seg_laddr),
      .o_seg_beats  (seg_beats),
      .o_seg_covered(unused_seg_covered),
      .o_seg_last   (seg_last),
      .o_seg_tag    (seg_id)
  );

  assign o_rline_valid = seg_valid && rlq_in_ready;
  assign o_rline_laddr = seg_laddr;
  assign seg_ready = i_rline_ready && rlq_in_ready;

  bnt_fifo #(
      .WIDTH          (RLQ_W),
      .DEPTH          (RLQ_DEPTH),
      .CHECK_IN_STABLE(1'b0)
  ) u_rlq (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (o_rline_valid && i_rline_ready),
      .o_in_ready (rlq_in_ready),
      .i_in_data  ({seg_id, seg_beats, seg_last}),
      .o_out_valid(rlq_valid),
      .i_out_ready(rlq_pop),
      .o_out_data (rlq_data),
      .o_count    (unused_rlq_count),
      .o_full     (unused_rlq_full),
      .o_empty    (unused_rlq_empty)
  );

  assign {rlq_id, rlq_beats, rlq_last} = rlq_data;

  // r beats from the returned line
  assign line_end = rbeat_r == rlq_beats;
  assign r_load = !rvalid_r || i_rready;
  assign beat_go = i_rdat_valid && rlq_valid && r_load;
  assign o_rdat_ready = rlq_valid && r_load && line_end;
  assign rlq_pop = i_rdat_valid && o_rdat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rbeat_r  <= '0;
      rvalid_r <= 1'b0;
    end else begin
      if (beat_go) begin
        rbeat_r  <= line_end ? '0 : rbeat_r + 1'b1;
        rvalid_r <= 1'b1;
      end else if (i_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_go) begin
      rid_r <= rlq_id;
      rdata_r <= i_rdat_data;
      rpoison_r <= i_rdat_poison;
      rlast_r <= rlq_last && line_end;
    end
  end

  // closed while i_rst_n is low, as the beat is dropped at the next edge
  assign o_rvalid = rvalid_r && i_rst_n;
  assign o_rid = rid_r;
  assign o_rdata = rdata_r;
  assign o_rresp = rpoison_r ? RESP_SLVERR : RESP_OKAY;
  assign o_rlast = rlast_r;
  assign o_rerr_ev = rlq_pop && i_rdat_poison;

  // ar queue pointers wrap at its depth
  if (ARQ_DEPTH != (1 << ARQ_PTR_W)) begin : g_arq_check
    $error("ARQ_DEPTH must be a power of two");
  end

  a_arq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_take |-> arq_cnt_r < ARQ_FULL);
  a_arq_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arq_pop |-> arq_cnt_r != '0);
  a_arq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (arq_cnt_r <= ARQ_FULL) && (ARQ_PTR_W'(arq_cnt_r) == arq_wptr_r - arq_rptr_r));

  // line data only for requested lines
  a_rdat_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_rdat_valid |-> rlq_valid);
  a_rbeat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rlq_valid |-> rbeat_r <= rlq_beats);

  // ar held until taken
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_arvalid && !o_arready |=> i_arvalid && $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}
  ));

  // line data held until its last beat is loaded
  a_rdat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_rdat_valid && !o_rdat_ready |=> i_rdat_valid && $stable(
      {i_rdat_data, i_rdat_poison}
  ));

  // line request and r held until taken
  a_rline_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && seg_valid && rlq_in_ready && !i_rline_ready |=> seg_valid && rlq_in_ready && $stable(
      seg_laddr
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && rvalid_r && !i_rready |=> rvalid_r && $stable(
      {rid_r, rdata_r, rpoison_r, rlast_r}
  ));

endmodule
