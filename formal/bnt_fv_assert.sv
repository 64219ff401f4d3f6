module bnt_fv_assert (
    input logic i_ok
);

  always_comb begin
    assert (i_ok);
  end

endmodule
