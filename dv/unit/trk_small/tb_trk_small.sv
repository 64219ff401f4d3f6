module tb_trk_small;

  localparam int NTRK_SMALL = 8;

  tb_trk #(
      .NTRK(NTRK_SMALL)
  ) u_tb ();

endmodule
