module bnt_fv_cover (
    input logic i_ok
);

  always_comb begin
    cover (i_ok);
  end

endmodule
