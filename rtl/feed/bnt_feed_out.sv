module bnt_feed_out
  import bnt_feed_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // records from the sequencer
    input  logic    i_rec_valid,
    output logic    o_rec_ready,
    input  record_t i_rec,

    // packet reads
    output logic  o_pkt_valid,
    input  logic  i_pkt_ready,
    output line_e o_pkt_line,
    output free_t o_pkt,

    input  logic              i_cell_valid,
    output logic              o_cell_ready,
    input  logic [DATA_W-1:0] i_cell_data,
    input  logic              i_cell_last,

    // record stream
    output logic              o_rec_tvalid,
    input  logic              i_rec_tready,
    output logic [DATA_W-1:0] o_rec_tdata,
    output logic [KEEP_W-1:0] o_rec_tkeep,
    output logic              o_rec_tlast,

    // counter events
    output logic [GLOBAL_CNT-1:0] o_gcnt_ev,
    output logic [     SEQ_W-1:0] o_lost_count
);

  localparam int REC_W = $bits(record_t);
  localparam int REC_CNT_W = $clog2(REC_DEPTH + 1);
  localparam int OUT_DEPTH = 2;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int TYPE_W = $bits(rec_type_e);

  // one beat of the record stream, marked when it is a header
  typedef struct packed {
    logic              hdr;
    logic              last;
    logic [KEEP_W-1:0] keep;
    logic [DATA_W-1:0] data;
  } beat_t;

  localparam int BEAT_W = $bits(beat_t);

  // little endian field into a beat
  function automatic logic [DATA_W-1:0] put_le(input logic [DATA_W-1:0] beat, input int offs,
                                               input logic [SEQ_W-1:0] value, input int bytes);
    logic [DATA_W-1:0] acc;
    acc = beat;
    for (int b = 0; b < bytes; b++) begin
      acc[8*(offs+b)+:8] = value[8*b+:8];
    end
    return acc;
  endfunction

  // record queue
  logic                      queue_push;
  logic                      queue_valid;
  logic      [    REC_W-1:0] queue_bits;
  logic                      head_valid;
  logic                      head_pop;
  record_t                   head;
  logic                      head_data;
  logic                      head_cells;
  logic      [REC_CNT_W-1:0] unused_rec_count;
  logic                      unused_rec_full;
  logic                      unused_rec_empty;

  // header and payload
  logic      [   DATA_W-1:0] hdr_data;
  logic      [   KEEP_W-1:0] tail_keep;
  logic                      pkt_take;
  logic                      pkt_done_r;
  logic                      pay_active_r;
  logic      [   KEEP_W-1:0] pay_keep_r;
  logic                      cell_take;

  // output queue
  logic                      out_push;
  logic                      out_ready;
  beat_t                     out_in;
  logic                      out_valid;
  logic      [   BEAT_W-1:0] out_bits;
  beat_t                     out_head;
  logic                      out_take;
  rec_type_e                 out_type;
  logic      [OUT_CNT_W-1:0] unused_out_count;
  logic                      unused_out_full;
  logic                      unused_out_empty;

  // A record that finds the queue empty is the head in its own cycle and goes straight to the
  // output queue when it can, which saves a cycle of latency. It is queued otherwise.
  assign queue_push = i_rec_valid && (queue_valid || !head_pop);

  bnt_fifo #(
      .WIDTH(REC_W),
      .DEPTH(REC_DEPTH)
  ) u_rec_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (queue_push),
      .o_in_ready (o_rec_ready),
      .i_in_data  (i_rec),
      .o_out_valid(queue_valid),
      .i_out_ready(head_pop && queue_valid),
      .o_out_data (queue_bits),
      .o_count    (unused_rec_count),
      .o_full     (unused_rec_full),
      .o_empty    (unused_rec_empty)
  );

  assign head_valid = queue_valid || i_rec_valid;
  assign head = queue_valid ? record_t'(queue_bits) : i_rec;
  assign head_data = head.rtype == REC_DATA;
  assign head_cells = head_data && (head.cells != '0);

  // header beat, fields that the type does not carry are zero
  always_comb begin
    hdr_data = '0;
    hdr_data = put_le(hdr_data, RH_TYPE, SEQ_W'(head.rtype), 1);
    hdr_data = put_le(hdr_data, RH_CHANNEL, SEQ_W'(head.ch), 1);
    hdr_data = put_le(hdr_data, RH_SEQ, head.seq, 8);
    if (head_data) begin
      hdr_data = put_le(hdr_data, RH_SOURCE, SEQ_W'(head.src), 1);
      hdr_data = put_le(hdr_data, RH_COUNT, SEQ_W'(head.count), 2);
      hdr_data = put_le(hdr_data, RH_SKIP, SEQ_W'(head.skip), 2);
      hdr_data = put_le(hdr_data, RH_PAY_BYTES, SEQ_W'(head.pay_bytes), 2);
    end
    if (head.rtype == REC_GAP) begin
      hdr_data = put_le(hdr_data, RH_LOST_SEQ, head.lost_seq, 8);
      hdr_data = put_le(hdr_data, RH_LOST_COUNT, head.lost_count, 8);
    end
    for (int b = 0; b < SESSION_W / 8; b++) begin
      hdr_data[8*(RH_SESSION+b)+:8] = head.session[SESSION_W-8-8*b+:8];
    end
  end

  // keep of the last payload beat
  always_comb begin
    tail_keep = '1;
    if (head.pay_bytes[BEAT_OFFS_W-1:0] != '0) begin
      tail_keep = ~({KEEP_W{1'b1}} << head.pay_bytes[BEAT_OFFS_W-1:0]);
    end
  end

  // The head's packet is asked for as soon as it reaches the head, so that the first cell
  // can follow the header beat. The header waits for that request to be taken.
  assign o_pkt_valid = head_valid && head_cells && !pkt_done_r;
  assign o_pkt_line = (head.src == SRC_LINE_B || head.src == SRC_RETX_B) ? LINE_B : LINE_A;
  assign o_pkt.first_cell = head.first_cell;
  assign o_pkt.cells = head.cells;
  assign pkt_take = o_pkt_valid && i_pkt_ready;

  assign head_pop = head_valid && !pay_active_r && out_ready &&
      (!head_cells || pkt_done_r || pkt_take);
  assign o_cell_ready = pay_active_r && out_ready;
  assign cell_take = i_cell_valid && o_cell_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_done_r   <= 1'b0;
      pay_active_r <= 1'b0;
    end else begin
      if (head_pop) begin
        pkt_done_r <= 1'b0;
      end else if (pkt_take) begin
        pkt_done_r <= 1'b1;
      end
      if (head_pop && head_cells) begin
        pay_active_r <= 1'b1;
      end else if (cell_take && i_cell_last) begin
        pay_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_pop) begin
      pay_keep_r <= tail_keep;
    end
  end

  // output queue, two beats so that the cell ready does not wait on the stream's ready
  assign out_push = head_pop || cell_take;

  always_comb begin
    out_in.hdr  = head_pop;
    out_in.last = head_pop ? !head_cells : i_cell_last;
    out_in.keep = (!head_pop && i_cell_last) ? pay_keep_r : '1;
    out_in.data = head_pop ? hdr_data : i_cell_data;
  end

  bnt_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_q (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_in_valid (out_push),
      .o_in_ready (out_ready),
      .i_in_data  (out_in),
      .o_out_valid(out_valid),
      .i_out_ready(i_rec_tready),
      .o_out_data (out_bits),
      .o_count    (unused_out_count),
      .o_full     (unused_out_full),
      .o_empty    (unused_out_empty)
  );

  assign out_head     = beat_t'(out_bits);
  assign o_rec_tvalid = out_valid;
  assign o_rec_tdata  = out_head.data;
  assign o_rec_tkeep  = out_head.keep;
  assign o_rec_tlast  = out_head.last;

  // counter events at the header's handshake
  assign out_take     = out_valid && i_rec_tready;
  assign out_type     = rec_type_e'(out_head.data[8*RH_TYPE+:TYPE_W]);

  always_comb begin
    o_gcnt_ev = '0;
    o_gcnt_ev[CNT_REC_DATA] = out_take && out_head.hdr && out_type == REC_DATA;
    o_gcnt_ev[CNT_REC_GAP] = out_take && out_head.hdr && out_type == REC_GAP;
    o_gcnt_ev[CNT_REC_END] = out_take && out_head.hdr && out_type == REC_END;
    o_gcnt_ev[CNT_MSG_LOST] = o_gcnt_ev[CNT_REC_GAP];
    o_gcnt_ev[CNT_REC_STALL] = out_valid && !i_rec_tready;
  end

  assign o_lost_count = out_head.data[8*RH_LOST_COUNT+:SEQ_W];

  // assertions
  logic [NCELL_W-1:0] cell_count_r;
  logic [NCELL_W-1:0] pay_cells_r;
  logic               expect_hdr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cell_count_r <= '0;
      pay_cells_r  <= '0;
      expect_hdr_r <= 1'b1;
    end else begin
      if (head_pop) begin
        cell_count_r <= '0;
        pay_cells_r  <= head.cells;
      end else if (cell_take) begin
        cell_count_r <= cell_count_r + 1'b1;
      end
      if (out_take) begin
        expect_hdr_r <= out_head.last;
      end
    end
  end

  a_rec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_rec_tvalid && !i_rec_tready |=> o_rec_tvalid && $stable(
      o_rec_tdata
  ) && $stable(
      o_rec_tkeep
  ) && $stable(
      o_rec_tlast
  ));
  a_pkt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_pkt_valid && !i_pkt_ready |=> o_pkt_valid && $stable(
      o_pkt
  ) && $stable(
      o_pkt_line
  ));
  a_cell_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_cell_valid && !o_cell_ready |=> i_cell_valid && $stable(
      i_cell_data
  ) && $stable(
      i_cell_last
  ));
  a_one_header_per_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_tvalid |-> out_head.hdr == expect_hdr_r);
  a_header_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(head_pop && cell_take));
  a_cells_of_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cell_take |-> (cell_count_r < pay_cells_r) &&
      (i_cell_last == (cell_count_r + 1'b1 == pay_cells_r)));
  a_cell_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_pop && head_cells |-> pkt_done_r || pkt_take);

endmodule
