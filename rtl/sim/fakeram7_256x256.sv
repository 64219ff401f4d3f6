module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int WORDS = 256;

  // no reset and no initial value, so the content starts unknown
  logic [255:0] mem[WORDS];

  // whole-word write
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // The library gives no read data for a write cycle, so the output turns unknown after a
  // write and holds its value while the macro is not enabled.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= we_in ? 'x : mem[addr_in];
    end
  end

endmodule
