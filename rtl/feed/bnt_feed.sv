module bnt_feed
  import bnt_feed_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // line a
    input logic              i_rxa_tvalid,
    input logic [DATA_W-1:0] i_rxa_tdata,
    input logic [KEEP_W-1:0] i_rxa_tkeep,
    input logic              i_rxa_tlast,
    input logic              i_rxa_tuser,

    // line b
    input logic              i_rxb_tvalid,
    input logic [DATA_W-1:0] i_rxb_tdata,
    input logic [KEEP_W-1:0] i_rxb_tkeep,
    input logic              i_rxb_tlast,
    input logic              i_rxb_tuser,

    // request frames
    output logic              o_tx_tvalid,
    input  logic              i_tx_tready,
    output logic [DATA_W-1:0] o_tx_tdata,
    output logic [KEEP_W-1:0] o_tx_tkeep,
    output logic              o_tx_tlast,

    // records
    output logic              o_rec_tvalid,
    input  logic              i_rec_tready,
    output logic [DATA_W-1:0] o_rec_tdata,
    output logic [KEEP_W-1:0] o_rec_tkeep,
    output logic              o_rec_tlast,

    // apb
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,
    output logic                  o_irq
);

  // settings and channel state
  global_cfg_t                  global_cfg;
  ch_cfg_t                      ch_cfg      [  NUM_CH];
  ch_view_t                     ch_view     [  NUM_CH];
  ch_status_t                   ch_status   [  NUM_CH];

  // admission
  logic                         rsv_valid   [NUM_LINE];
  logic                         rsv_sub     [NUM_LINE];
  logic        [ SUB_RSV_W-1:0] rsv_first   [NUM_LINE];
  logic        [ SUB_RSV_W-1:0] rsv_second  [NUM_LINE];
  logic        [ SUB_CNT_W-1:0] avail       [NUM_LINE] [NUM_SUB];
  logic                         ret_valid   [NUM_LINE];
  logic        [ SUB_RSV_W-1:0] ret_cells   [NUM_LINE] [NUM_SUB];

  // cell writes
  logic                         wr_valid    [NUM_LINE];
  logic                         wr_sub      [NUM_LINE];
  logic                         wr_first    [NUM_LINE];
  logic        [    DATA_W-1:0] wr_data     [NUM_LINE];
  logic        [    CELL_W-1:0] wr_cell     [NUM_LINE];

  // arrivals
  logic                         arr_valid   [NUM_LINE];
  logic                         arr_ready   [NUM_LINE];
  arrival_t                     arr         [NUM_LINE];

  // packets to free
  logic                         free_valid  [NUM_LINE];
  logic                         free_ready  [NUM_LINE];
  free_t                        free_pkt    [NUM_LINE];

  // records and their packets
  logic                         rec_valid;
  logic                         rec_ready;
  record_t                      rec;
  logic                         pkt_valid;
  logic                         pkt_ready;
  line_e                        pkt_line;
  free_t                        pkt;
  logic                         cell_valid;
  logic                         cell_ready;
  logic        [    DATA_W-1:0] cell_data;
  logic                         cell_last;

  // requests
  logic                         req_valid;
  logic                         req_ready;
  retx_req_t                    req;
  logic                         sent;

  // events and status
  logic        [  LINE_CNT-1:0] rx_cnt_ev   [NUM_LINE];
  logic        [  LINE_CNT-1:0] seq_cnt_ev  [NUM_LINE];
  logic        [GLOBAL_CNT-1:0] seq_gcnt_ev;
  logic        [GLOBAL_CNT-1:0] out_gcnt_ev;
  logic        [GLOBAL_CNT-1:0] gcnt_ev;
  logic        [     SEQ_W-1:0] lost_count;
  logic                         drained;
  logic        [      CELL_W:0] free_cells  [NUM_LINE];
  logic        [HOLD_CNT_W-1:0] hold_free   [NUM_LINE];

  bnt_feed_rx #(
      .LINE(int'(LINE_A))
  ) u_rx_a (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rx_tvalid (i_rxa_tvalid),
      .i_rx_tdata  (i_rxa_tdata),
      .i_rx_tkeep  (i_rxa_tkeep),
      .i_rx_tlast  (i_rxa_tlast),
      .i_rx_tuser  (i_rxa_tuser),
      .i_global    (global_cfg),
      .i_ch_cfg    (ch_cfg),
      .i_ch_view   (ch_view),
      .o_rsv_valid (rsv_valid[LINE_A]),
      .o_rsv_sub   (rsv_sub[LINE_A]),
      .o_rsv_first (rsv_first[LINE_A]),
      .o_rsv_second(rsv_second[LINE_A]),
      .i_avail     (avail[LINE_A]),
      .o_ret_valid (ret_valid[LINE_A]),
      .o_ret_cells (ret_cells[LINE_A]),
      .o_wr_valid  (wr_valid[LINE_A]),
      .o_wr_sub    (wr_sub[LINE_A]),
      .o_wr_first  (wr_first[LINE_A]),
      .o_wr_data   (wr_data[LINE_A]),
      .i_wr_cell   (wr_cell[LINE_A]),
      .o_arr_valid (arr_valid[LINE_A]),
      .i_arr_ready (arr_ready[LINE_A]),
      .o_arr       (arr[LINE_A]),
      .o_cnt_ev    (rx_cnt_ev[LINE_A])
  );

  bnt_feed_rx #(
      .LINE(int'(LINE_B))
  ) u_rx_b (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rx_tvalid (i_rxb_tvalid),
      .i_rx_tdata  (i_rxb_tdata),
      .i_rx_tkeep  (i_rxb_tkeep),
      .i_rx_tlast  (i_rxb_tlast),
      .i_rx_tuser  (i_rxb_tuser),
      .i_global    (global_cfg),
      .i_ch_cfg    (ch_cfg),
      .i_ch_view   (ch_view),
      .o_rsv_valid (rsv_valid[LINE_B]),
      .o_rsv_sub   (rsv_sub[LINE_B]),
      .o_rsv_first (rsv_first[LINE_B]),
      .o_rsv_second(rsv_second[LINE_B]),
      .i_avail     (avail[LINE_B]),
      .o_ret_valid (ret_valid[LINE_B]),
      .o_ret_cells (ret_cells[LINE_B]),
      .o_wr_valid  (wr_valid[LINE_B]),
      .o_wr_sub    (wr_sub[LINE_B]),
      .o_wr_first  (wr_first[LINE_B]),
      .o_wr_data   (wr_data[LINE_B]),
      .i_wr_cell   (wr_cell[LINE_B]),
      .o_arr_valid (arr_valid[LINE_B]),
      .i_arr_ready (arr_ready[LINE_B]),
      .o_arr       (arr[LINE_B]),
      .o_cnt_ev    (rx_cnt_ev[LINE_B])
  );

  bnt_feed_buf u_buf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rsv_valid (rsv_valid),
      .i_rsv_sub   (rsv_sub),
      .i_rsv_first (rsv_first),
      .i_rsv_second(rsv_second),
      .o_avail     (avail),
      .i_ret_valid (ret_valid),
      .i_ret_cells (ret_cells),
      .i_wr_valid  (wr_valid),
      .i_wr_sub    (wr_sub),
      .i_wr_first  (wr_first),
      .i_wr_data   (wr_data),
      .o_wr_cell   (wr_cell),
      .i_free_valid(free_valid),
      .o_free_ready(free_ready),
      .i_free      (free_pkt),
      .i_pkt_valid (pkt_valid),
      .o_pkt_ready (pkt_ready),
      .i_pkt_line  (pkt_line),
      .i_pkt       (pkt),
      .o_cell_valid(cell_valid),
      .i_cell_ready(cell_ready),
      .o_cell_data (cell_data),
      .o_cell_last (cell_last),
      .o_free_cells(free_cells)
  );

  bnt_feed_seq u_seq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_global    (global_cfg),
      .i_ch_cfg    (ch_cfg),
      .i_arr_valid (arr_valid),
      .o_arr_ready (arr_ready),
      .i_arr       (arr),
      .o_ch_view   (ch_view),
      .o_ch_status (ch_status),
      .o_free_valid(free_valid),
      .i_free_ready(free_ready),
      .o_free      (free_pkt),
      .o_rec_valid (rec_valid),
      .i_rec_ready (rec_ready),
      .o_rec       (rec),
      .o_req_valid (req_valid),
      .i_req_ready (req_ready),
      .o_req       (req),
      .o_cnt_ev    (seq_cnt_ev),
      .o_gcnt_ev   (seq_gcnt_ev),
      .o_drained   (drained),
      .o_hold_free (hold_free)
  );

  bnt_feed_req u_req (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_global   (global_cfg),
      .i_ch_cfg   (ch_cfg),
      .i_req_valid(req_valid),
      .o_req_ready(req_ready),
      .i_req      (req),
      .o_tx_tvalid(o_tx_tvalid),
      .i_tx_tready(i_tx_tready),
      .o_tx_tdata (o_tx_tdata),
      .o_tx_tkeep (o_tx_tkeep),
      .o_tx_tlast (o_tx_tlast),
      .o_sent     (sent)
  );

  bnt_feed_out u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rec_valid (rec_valid),
      .o_rec_ready (rec_ready),
      .i_rec       (rec),
      .o_pkt_valid (pkt_valid),
      .i_pkt_ready (pkt_ready),
      .o_pkt_line  (pkt_line),
      .o_pkt       (pkt),
      .i_cell_valid(cell_valid),
      .o_cell_ready(cell_ready),
      .i_cell_data (cell_data),
      .i_cell_last (cell_last),
      .o_rec_tvalid(o_rec_tvalid),
      .i_rec_tready(i_rec_tready),
      .o_rec_tdata (o_rec_tdata),
      .o_rec_tkeep (o_rec_tkeep),
      .o_rec_tlast (o_rec_tlast),
      .o_gcnt_ev   (out_gcnt_ev),
      .o_lost_count(lost_count)
  );

  // global counters, each unit driving its own
  always_comb begin
    gcnt_ev = out_gcnt_ev | seq_gcnt_ev;
    gcnt_ev[CNT_REQUESTS] = sent;
  end

  bnt_feed_csr u_csr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .o_pready    (o_pready),
      .o_prdata    (o_prdata),
      .o_pslverr   (o_pslverr),
      .o_global    (global_cfg),
      .o_ch_cfg    (ch_cfg),
      .i_ch_status (ch_status),
      .i_free_cells(free_cells),
      .i_hold_free (hold_free),
      .i_rx_cnt_ev (rx_cnt_ev),
      .i_seq_cnt_ev(seq_cnt_ev),
      .i_gcnt_ev   (gcnt_ev),
      .i_lost_count(lost_count),
      .i_drained   (drained),
      .o_irq       (o_irq)
  );

  // byte strobes and protection are ignored
  logic unused_apb;
  assign unused_apb = ^{i_pstrb, i_pprot};

  // assertions
  a_gcnt_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (out_gcnt_ev & seq_gcnt_ev) == '0);
  a_gcnt_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !out_gcnt_ev[CNT_REQUESTS] && !seq_gcnt_ev[CNT_REQUESTS]);

endmodule
