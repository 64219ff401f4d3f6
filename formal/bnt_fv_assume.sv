module bnt_fv_assume (
    input logic i_ok
);

  always_comb begin
    assume (i_ok);
  end

endmodule
