module bnt_sram_1rw #(
    parameter int WIDTH = 256,
    parameter int DEPTH = 256,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  localparam int MACRO_WORDS = 256;
  localparam int MACRO_BITS = 256;
  localparam int MACRO_AW = $clog2(MACRO_WORDS);
  localparam int NUM_MACRO = WIDTH / MACRO_BITS;

  if (DEPTH > MACRO_WORDS || AW > MACRO_AW || WIDTH % MACRO_BITS != 0) begin : g_size_check
    $error("bnt_sram_1rw: geometry does not fit fakeram7_256x256");
  end

  logic [MACRO_AW-1:0] addr;

  assign addr = MACRO_AW'(i_addr);

  // macros side by side, one slice of the word each
  for (genvar m = 0; m < NUM_MACRO; m++) begin : g_macro
    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(addr),
        .wd_in  (i_wdata[m*MACRO_BITS+:MACRO_BITS]),
        .rd_out (o_rdata[m*MACRO_BITS+:MACRO_BITS])
    );
  end

  a_we_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> i_en);
  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_en, i_we}));
  a_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> !$isunknown(i_addr));
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> 32'(i_addr) < DEPTH);

endmodule
