module bnt_csr
  import bnt_pkg::*;
#(
  parameter int NTRK = NUM_TRK,
  parameter int NCHAIN = NUM_CHAIN
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  // apb
  input  logic                i_psel,
  input  logic                i_penable,
  input  logic                i_pwrite,
  input  logic [11:0]         i_paddr,
  input  logic [31:0]         i_pwdata,
  input  logic [3:0]          i_pstrb,
  output logic                o_pready,
  output logic [31:0]         o_prdata,
  output logic                o_pslverr,

  // control
  output logic                o_stash_en,
  output win_t                o_win [NUM_WIN],

  // events
  input  logic [NUM_CNT-1:0]  i_cnt_ev,
  input  logic [NUM_IRQ-1:0]  i_irq_ev,
  input  logic [NUM_PERR-1:0] i_perr,
  input  logic [HP_TAG_W-1:0] i_perr_tag,

  output logic                o_irq
);

endmodule
