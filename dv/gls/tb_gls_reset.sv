module tb_gls_reset;
  import bnt_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 200;
  localparam int NUM_CTRL = 15;

  // clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // axi
  logic                          awvalid;
  logic                          awready;
  logic    [           ID_W-1:0] awid;
  logic    [         ADDR_W-1:0] awaddr;
  logic    [          LEN_W-1:0] awlen;
  logic    [                2:0] awsize;
  logic    [                1:0] awburst;
  logic                          awlock;
  logic    [                3:0] awcache;
  logic    [                2:0] awprot;
  logic    [                3:0] awqos;
  logic    [                3:0] awregion;
  logic    [       AWUSER_W-1:0] awuser;
  logic                          wvalid;
  logic                          wready;
  logic    [         DATA_W-1:0] wdata;
  logic    [         STRB_W-1:0] wstrb;
  logic                          wlast;
  logic    [        WUSER_W-1:0] wuser;
  logic                          bvalid;
  logic                          bready;
  logic    [           ID_W-1:0] bid;
  logic    [                1:0] bresp;
  logic                          arvalid;
  logic                          arready;
  logic    [           ID_W-1:0] arid;
  logic    [         ADDR_W-1:0] araddr;
  logic    [          LEN_W-1:0] arlen;
  logic    [                2:0] arsize;
  logic    [                1:0] arburst;
  logic                          arlock;
  logic    [                3:0] arcache;
  logic    [                2:0] arprot;
  logic    [                3:0] arqos;
  logic    [                3:0] arregion;
  logic                          rvalid;
  logic                          rready;
  logic    [           ID_W-1:0] rid;
  logic    [         DATA_W-1:0] rdata;
  logic    [                1:0] rresp;
  logic                          rlast;

  // apb
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic    [               11:0] paddr;
  logic    [               31:0] pwdata;
  logic    [                3:0] pstrb;
  logic    [                2:0] pprot;
  logic                          pready;
  logic    [               31:0] prdata;
  logic                          pslverr;
  logic                          irq;

  // host port
  logic                          hp_active;
  logic                          hp_req_valid;
  logic                          hp_req_ready;
  logic    [$bits(req_op_e)-1:0] hp_req_op;
  logic    [       HP_TAG_W-1:0] hp_req_tag;
  logic    [        LADDR_W-1:0] hp_req_addr;
  logic                          hp_wd_valid;
  logic                          hp_wd_ready;
  logic    [ $bits(wd_op_e)-1:0] hp_wd_op;
  logic    [       HP_TAG_W-1:0] hp_wd_tag;
  logic    [        LADDR_W-1:0] hp_wd_addr;
  logic    [         STRB_W-1:0] hp_wd_be;
  logic    [         CORE_W-1:0] hp_wd_core;
  logic                          hp_wd_poison;
  logic    [         DATA_W-1:0] hp_wd_data;
  logic                          hp_snp_valid;
  logic                          hp_snp_ready;
  logic    [      SNP_TAG_W-1:0] hp_snp_tag;
  logic    [        LADDR_W-1:0] hp_snp_addr;
  logic                          hp_sr_valid;
  logic                          hp_sr_ready;
  logic    [ $bits(sr_op_e)-1:0] hp_sr_op;
  logic    [      SNP_TAG_W-1:0] hp_sr_tag;
  logic                          hp_sr_poison;
  logic    [         DATA_W-1:0] hp_sr_data;
  logic                          hp_rsp_valid;
  logic                          hp_rsp_ready;
  logic    [       HP_TAG_W-1:0] hp_rsp_tag;
  logic                          hp_rd_valid;
  logic                          hp_rd_ready;
  rdd_op_e                       hp_rd_op;
  logic    [       HP_TAG_W-1:0] hp_rd_tag;
  logic                          hp_rd_poison;
  logic    [         DATA_W-1:0] hp_rd_data;

  bnt_iocb u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_awvalid     (awvalid),
      .o_awready     (awready),
      .i_awid        (awid),
      .i_awaddr      (awaddr),
      .i_awlen       (awlen),
      .i_awsize      (awsize),
      .i_awburst     (awburst),
      .i_awlock      (awlock),
      .i_awcache     (awcache),
      .i_awprot      (awprot),
      .i_awqos       (awqos),
      .i_awregion    (awregion),
      .i_awuser      (awuser),
      .i_wvalid      (wvalid),
      .o_wready      (wready),
      .i_wdata       (wdata),
      .i_wstrb       (wstrb),
      .i_wlast       (wlast),
      .i_wuser       (wuser),
      .o_bvalid      (bvalid),
      .i_bready      (bready),
      .o_bid         (bid),
      .o_bresp       (bresp),
      .i_arvalid     (arvalid),
      .o_arready     (arready),
      .i_arid        (arid),
      .i_araddr      (araddr),
      .i_arlen       (arlen),
      .i_arsize      (arsize),
      .i_arburst     (arburst),
      .i_arlock      (arlock),
      .i_arcache     (arcache),
      .i_arprot      (arprot),
      .i_arqos       (arqos),
      .i_arregion    (arregion),
      .o_rvalid      (rvalid),
      .i_rready      (rready),
      .o_rid         (rid),
      .o_rdata       (rdata),
      .o_rresp       (rresp),
      .o_rlast       (rlast),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_pready      (pready),
      .o_prdata      (prdata),
      .o_pslverr     (pslverr),
      .o_irq         (irq),
      .o_hp_active   (hp_active),
      .o_hp_req_valid(hp_req_valid),
      .i_hp_req_ready(hp_req_ready),
      .o_hp_req_op   (hp_req_op),
      .o_hp_req_tag  (hp_req_tag),
      .o_hp_req_addr (hp_req_addr),
      .o_hp_wd_valid (hp_wd_valid),
      .i_hp_wd_ready (hp_wd_ready),
      .o_hp_wd_op    (hp_wd_op),
      .o_hp_wd_tag   (hp_wd_tag),
      .o_hp_wd_addr  (hp_wd_addr),
      .o_hp_wd_be    (hp_wd_be),
      .o_hp_wd_core  (hp_wd_core),
      .o_hp_wd_poison(hp_wd_poison),
      .o_hp_wd_data  (hp_wd_data),
      .i_hp_snp_valid(hp_snp_valid),
      .o_hp_snp_ready(hp_snp_ready),
      .i_hp_snp_tag  (hp_snp_tag),
      .i_hp_snp_addr (hp_snp_addr),
      .o_hp_sr_valid (hp_sr_valid),
      .i_hp_sr_ready (hp_sr_ready),
      .o_hp_sr_op    (hp_sr_op),
      .o_hp_sr_tag   (hp_sr_tag),
      .o_hp_sr_poison(hp_sr_poison),
      .o_hp_sr_data  (hp_sr_data),
      .i_hp_rsp_valid(hp_rsp_valid),
      .o_hp_rsp_ready(hp_rsp_ready),
      .i_hp_rsp_tag  (hp_rsp_tag),
      .i_hp_rd_valid (hp_rd_valid),
      .o_hp_rd_ready (hp_rd_ready),
      .i_hp_rd_op    (hp_rd_op),
      .i_hp_rd_tag   (hp_rd_tag),
      .i_hp_rd_poison(hp_rd_poison),
      .i_hp_rd_data  (hp_rd_data)
  );

  // control outputs under check
  logic [NUM_CTRL-1:0] ctrl;
  string ctrl_name[NUM_CTRL];

  assign ctrl[0]  = awready;
  assign ctrl[1]  = wready;
  assign ctrl[2]  = bvalid;
  assign ctrl[3]  = arready;
  assign ctrl[4]  = rvalid;
  assign ctrl[5]  = hp_req_valid;
  assign ctrl[6]  = hp_wd_valid;
  assign ctrl[7]  = hp_snp_ready;
  assign ctrl[8]  = hp_sr_valid;
  assign ctrl[9]  = hp_rsp_ready;
  assign ctrl[10] = hp_rd_ready;
  assign ctrl[11] = hp_active;
  assign ctrl[12] = irq;
  assign ctrl[13] = pready;
  assign ctrl[14] = pslverr;

  initial begin
    ctrl_name = '{
        "o_awready",
        "o_wready",
        "o_bvalid",
        "o_arready",
        "o_rvalid",
        "o_hp_req_valid",
        "o_hp_wd_valid",
        "o_hp_snp_ready",
        "o_hp_sr_valid",
        "o_hp_rsp_ready",
        "o_hp_rd_ready",
        "o_hp_active",
        "o_irq",
        "o_pready",
        "o_pslverr"
    };
  end

  // idle inputs
  initial begin
    rst_n = 1'b0;
    awvalid = 1'b0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = '0;
    awlock = 1'b0;
    awcache = '0;
    awprot = '0;
    awqos = '0;
    awregion = '0;
    awuser = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    wlast = 1'b0;
    wuser = '0;
    bready = 1'b1;
    arvalid = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = '0;
    arlock = 1'b0;
    arcache = '0;
    arprot = '0;
    arqos = '0;
    arregion = '0;
    rready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    hp_req_ready = 1'b1;
    hp_wd_ready = 1'b1;
    hp_snp_valid = 1'b0;
    hp_snp_tag = '0;
    hp_snp_addr = '0;
    hp_sr_ready = 1'b1;
    hp_rsp_valid = 1'b0;
    hp_rsp_tag = '0;
    hp_rd_valid = 1'b0;
    hp_rd_op = RDD_GRANT_D;
    hp_rd_tag = '0;
    hp_rd_poison = 1'b0;
    hp_rd_data = '0;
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
      $display("FAIL tb_gls_reset: %0d of %0d control outputs unknown after %0d reset cycles",
               failed, NUM_CTRL, RESET_CYCLES);
      $fatal(1, "control outputs unknown after reset");
    end
    $display(
        "PASS tb_gls_reset: %0d control outputs known in all %0d cycles after %0d reset cycles",
        NUM_CTRL, CHECK_CYCLES, RESET_CYCLES);
    $finish;
  end

endmodule
