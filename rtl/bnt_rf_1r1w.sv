module bnt_rf_1r1w #(
    parameter int WIDTH = 64,
    localparam int DEPTH = 128,
    localparam int AW = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // write
    input logic             i_wen,
    input logic [   AW-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata,

    // read, data in the next cycle
    input  logic             i_ren,
    input  logic [   AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata
);

  localparam int MACRO_BITS = 64;
  localparam int NUM_MACRO = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int PAD_W = NUM_MACRO * MACRO_BITS;
  localparam logic [PAD_W-1:0] USED_BITS = {{(PAD_W - WIDTH) {1'b0}}, {WIDTH{1'b1}}};

  if (WIDTH < 1) begin : g_width_check
    $error("bnt_rf_1r1w: WIDTH must be at least 1");
  end

  logic [    PAD_W-1:0] wdata_pad;
  logic [    PAD_W-1:0] macro_rdata;

  // same-edge write forwarding, the hit kept once a column to keep its load small
  logic [NUM_MACRO-1:0] hit_r;
  logic [    PAD_W-1:0] fwd_data_r;
  logic [    PAD_W-1:0] rdata_pad;

  assign wdata_pad = PAD_W'(i_wdata);

  // columns of macros
  for (genvar m = 0; m < NUM_MACRO; m++) begin : g_column
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_ren),
        .wen_in   (i_wen),
        .raddr_in (i_raddr),
        .waddr_in (i_waddr),
        .wdata_in (wdata_pad[m*MACRO_BITS+:MACRO_BITS]),
        .wmask_in (USED_BITS[m*MACRO_BITS+:MACRO_BITS]),
        .rdata_out(macro_rdata[m*MACRO_BITS+:MACRO_BITS])
    );
  end

  // The macro's read of a word written at the same edge is not characterized, so the word is
  // forwarded from a register. The hit is kept while no read is made, like the macro output.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else if (i_ren) begin
      hit_r <= {NUM_MACRO{i_wen && (i_waddr == i_raddr)}};
    end
  end

  // Every write is kept, but for one that is forwarded while no new read is made. The
  // address comparison then stays off the data registers' enable.
  always_ff @(posedge i_clk) begin
    if (i_wen && (i_ren || !hit_r[0])) begin
      fwd_data_r <= wdata_pad;
    end
  end

  for (genvar m = 0; m < NUM_MACRO; m++) begin : g_forward
    assign rdata_pad[m*MACRO_BITS+:MACRO_BITS] = hit_r[m] ?
        fwd_data_r[m*MACRO_BITS+:MACRO_BITS] : macro_rdata[m*MACRO_BITS+:MACRO_BITS];
  end

  assign o_rdata = rdata_pad[WIDTH-1:0];

  if (PAD_W > WIDTH) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^rdata_pad[PAD_W-1:WIDTH];
  end

  a_waddr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wen |-> !$isunknown(i_waddr));
  a_raddr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ren |-> !$isunknown(i_raddr));

endmodule
