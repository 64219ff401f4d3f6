module tb_ord_props;

  tb_ord #(
      .NTRK  (4),
      .NCHAIN(2)
  ) u_tb ();

endmodule
