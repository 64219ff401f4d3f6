module tb_feed_buf_props;

  tb_feed_buf u_tb ();

endmodule
