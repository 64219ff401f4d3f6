module tb_feed_seq_props;

  tb_feed_seq u_tb ();

endmodule
