module tb_snp_props;

  tb_snp u_tb ();

endmodule
