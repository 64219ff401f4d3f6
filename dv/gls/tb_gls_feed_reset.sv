module tb_gls_feed_reset;
  import bnt_feed_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 200;
  localparam int NUM_CTRL = 6;

  // clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // lines
  logic                  rxa_tvalid;
  logic [    DATA_W-1:0] rxa_tdata;
  logic [    KEEP_W-1:0] rxa_tkeep;
  logic                  rxa_tlast;
  logic                  rxa_tuser;
  logic                  rxb_tvalid;
  logic [    DATA_W-1:0] rxb_tdata;
  logic [    KEEP_W-1:0] rxb_tkeep;
  logic                  rxb_tlast;
  logic                  rxb_tuser;

  // request frames
  logic                  tx_tvalid;
  logic                  tx_tready;
  logic [    DATA_W-1:0] tx_tdata;
  logic [    KEEP_W-1:0] tx_tkeep;
  logic                  tx_tlast;

  // records
  logic                  rec_tvalid;
  logic                  rec_tready;
  logic [    DATA_W-1:0] rec_tdata;
  logic [    KEEP_W-1:0] rec_tkeep;
  logic                  rec_tlast;

  // apb
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;
  logic                  irq;

  bnt_feed u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rxa_tvalid(rxa_tvalid),
      .i_rxa_tdata (rxa_tdata),
      .i_rxa_tkeep (rxa_tkeep),
      .i_rxa_tlast (rxa_tlast),
      .i_rxa_tuser (rxa_tuser),
      .i_rxb_tvalid(rxb_tvalid),
      .i_rxb_tdata (rxb_tdata),
      .i_rxb_tkeep (rxb_tkeep),
      .i_rxb_tlast (rxb_tlast),
      .i_rxb_tuser (rxb_tuser),
      .o_tx_tvalid (tx_tvalid),
      .i_tx_tready (tx_tready),
      .o_tx_tdata  (tx_tdata),
      .o_tx_tkeep  (tx_tkeep),
      .o_tx_tlast  (tx_tlast),
      .o_rec_tvalid(rec_tvalid),
      .i_rec_tready(rec_tready),
      .o_rec_tdata (rec_tdata),
      .o_rec_tkeep (rec_tkeep),
      .o_rec_tlast (rec_tlast),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pprot     (pprot),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_irq       (irq)
  );

  // control outputs under check
  logic [NUM_CTRL-1:0] ctrl;
  string ctrl_name[NUM_CTRL];

  assign ctrl[0] = tx_tvalid;
  assign ctrl[1] = rec_tvalid;
  assign ctrl[2] = irq;
  assign ctrl[3] = pready;
  assign ctrl[4] = pslverr;
  assign ctrl[5] = ^prdata;

  initial begin
    ctrl_name = '{"o_tx_tvalid", "o_rec_tvalid", "o_irq", "o_pready", "o_pslverr", "o_prdata"};
  end

  // idle inputs
  initial begin
    rst_n = 1'b0;
    rxa_tvalid = 1'b0;
    rxa_tdata = '0;
    rxa_tkeep = '0;
    rxa_tlast = 1'b0;
    rxa_tuser = 1'b0;
    rxb_tvalid = 1'b0;
    rxb_tdata = '0;
    rxb_tkeep = '0;
    rxb_tlast = 1'b0;
    rxb_tuser = 1'b0;
    tx_tready = 1'b1;
    rec_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // reset, then one check a cycle
  // rst_n rises by a nonblocking write at a rising edge, which still resets, so the first
  // falling edge checked shows the reset state and each later one a further cycle
  int unknown_cycles[NUM_CTRL];
  int first_unknown [NUM_CTRL];

  initial begin
    int failed;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      for (int i = 0; i < NUM_CTRL; i++) begin
        if ($isunknown(ctrl[i])) begin
          if (unknown_cycles[i] == 0) first_unknown[i] = cycle;
          unknown_cycles[i]++;
        end
      end
    end

    failed = 0;
    for (int i = 0; i < NUM_CTRL; i++) begin
      if (unknown_cycles[i] != 0) begin
        failed++;
        $display("%s: unknown in %0d of %0d cycles after reset, first in cycle %0d", ctrl_name[i],
                 unknown_cycles[i], CHECK_CYCLES, first_unknown[i]);
      end else begin
        $display("%s: known in all %0d cycles after reset", ctrl_name[i], CHECK_CYCLES);
      end
    end

    if (failed != 0) begin
      $display("FAIL tb_gls_feed_reset: %0d of %0d control outputs unknown after %0d reset cycles",
               failed, NUM_CTRL, RESET_CYCLES);
      $fatal(1, "control outputs unknown after reset");
    end
    $display(
        "PASS tb_gls_feed_reset: %0d control outputs known in all %0d cycles after %0d reset cycles",
        NUM_CTRL, CHECK_CYCLES, RESET_CYCLES);
    $finish;
  end

endmodule
