// proof model of the register-file macro with the first WORDS words only, for users whose
// addresses stay below WORDS
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  localparam int WORDS = 4;
  localparam int WORD_W = $clog2(WORDS);

  logic [63:0] mem[WORDS];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in[WORD_W-1:0]] <= (mem[waddr_in[WORD_W-1:0]] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in[WORD_W-1:0]];
    end
  end

`ifdef FORMAL
  bnt_fv_assert u_f_words (
      .i_ok((!ren_in || (32'(raddr_in) < WORDS)) && (!wen_in || (32'(waddr_in) < WORDS)))
  );
`endif

endmodule
