module bnt_ram_1r1w
  import bnt_pkg::*;
#(
    parameter int DEPTH = NUM_SLOT,
    localparam int AW = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // write
    input logic              i_wen,
    input logic [    AW-1:0] i_waddr,
    input logic [STRB_W-1:0] i_wbe,
    input logic [DATA_W-1:0] i_wdata,
    input logic              i_wmask_en,
    input logic [STRB_W-1:0] i_wmask,

    // read
    input  logic              i_ren,
    input  logic [    AW-1:0] i_raddr,
    input  logic [    AW-1:0] i_rmask_addr,
    output logic [DATA_W-1:0] o_rdata,
    output logic [STRB_W-1:0] o_rmask
);

  localparam int MACRO_WORDS = 128;
  localparam int MACRO_BITS = 64;
  localparam int MACRO_AW = $clog2(MACRO_WORDS);
  localparam int NUM_DATA_MACRO = DATA_W / MACRO_BITS;
  localparam int BYTE_BITS = 8;

  if (DEPTH > MACRO_WORDS || AW > MACRO_AW || STRB_W != MACRO_BITS) begin : g_size_check
    $error("bnt_ram_1r1w: geometry does not fit fakeregfile_128x64");
  end

  logic [MACRO_AW-1:0] waddr;
  logic [MACRO_AW-1:0] raddr;
  logic [MACRO_AW-1:0] rmask_addr;
  logic [  DATA_W-1:0] wbits;
  logic [  DATA_W-1:0] macro_rdata;
  logic [  STRB_W-1:0] macro_rmask;

  // same-cycle write forwarding
  logic                ren_r;
  logic                wen_r;
  logic                wmask_en_r;
  logic [MACRO_AW-1:0] raddr_r;
  logic [MACRO_AW-1:0] rmask_addr_r;
  logic [MACRO_AW-1:0] waddr_r;
  logic                data_hit;
  logic                mask_hit;
  logic [  STRB_W-1:0] fwd_be_r;
  logic [  DATA_W-1:0] fwd_data_r;
  logic [  STRB_W-1:0] fwd_mask_r;

  assign waddr = MACRO_AW'(i_waddr);
  assign raddr = MACRO_AW'(i_raddr);
  assign rmask_addr = MACRO_AW'(i_rmask_addr);

  // byte enables to bit mask
  always_comb begin
    for (int b = 0; b < DATA_W; b++) begin
      wbits[b] = i_wbe[b/BYTE_BITS];
    end
  end

  // line data
  for (genvar m = 0; m < NUM_DATA_MACRO; m++) begin : g_data
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_ren),
        .wen_in   (i_wen),
        .raddr_in (raddr),
        .waddr_in (waddr),
        .wdata_in (i_wdata[m*MACRO_BITS+:MACRO_BITS]),
        .wmask_in (wbits[m*MACRO_BITS+:MACRO_BITS]),
        .rdata_out(macro_rdata[m*MACRO_BITS+:MACRO_BITS])
    );
  end

  // byte masks
  fakeregfile_128x64 u_mask_macro (
      .rclk     (i_clk),
      .wclk     (i_clk),
      .ren_in   (i_ren),
      .wen_in   (i_wen && i_wmask_en),
      .raddr_in (rmask_addr),
      .waddr_in (waddr),
      .wdata_in (i_wmask),
      .wmask_in ('1),
      .rdata_out(macro_rmask)
  );

  // The macro's read of a word written at the same edge is not characterized, so the
  // written bytes are forwarded from a register. Both addresses are registered and compared
  // in the data cycle, beside the macro's own access, because the read address arrives late
  // from the port arbitration.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ren_r      <= 1'b0;
      wen_r      <= 1'b0;
      wmask_en_r <= 1'b0;
    end else begin
      ren_r      <= i_ren;
      wen_r      <= i_wen;
      wmask_en_r <= i_wmask_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ren) begin
      raddr_r      <= raddr;
      rmask_addr_r <= rmask_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wen) begin
      waddr_r    <= waddr;
      fwd_be_r   <= i_wbe;
      fwd_data_r <= i_wdata;
      fwd_mask_r <= i_wmask;
    end
  end

  assign data_hit = ren_r && wen_r && (waddr_r == raddr_r);
  assign mask_hit = ren_r && wen_r && wmask_en_r && (waddr_r == rmask_addr_r);

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      o_rdata[b*BYTE_BITS+:BYTE_BITS] = (data_hit && fwd_be_r[b]) ?
          fwd_data_r[b*BYTE_BITS+:BYTE_BITS] : macro_rdata[b*BYTE_BITS+:BYTE_BITS];
    end
  end

  assign o_rmask = mask_hit ? fwd_mask_r : macro_rmask;

  a_waddr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wen |-> !$isunknown(i_waddr));
  a_raddr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ren |-> !$isunknown(
      {i_raddr, i_rmask_addr}
  ));
  a_waddr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wen |-> 32'(i_waddr) < DEPTH);
  a_raddr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ren |-> (32'(i_raddr) < DEPTH) && (32'(i_rmask_addr) < DEPTH));

endmodule
