module bnt_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_gnt,
    output logic             o_gnt_valid,
    output logic [IDX_W-1:0] o_gnt_idx
);

  // bits at and above the lowest set bit, log depth
  function automatic logic [N-1:0] fill_up(input logic [N-1:0] vec);
    logic [N-1:0] acc;
    acc = vec;
    for (int s = 1; s < N; s = s * 2) begin
      acc = acc | (acc << s);
    end
    return acc;
  endfunction

  // one-hot to index
  function automatic logic [IDX_W-1:0] encode(input logic [N-1:0] onehot);
    logic [IDX_W-1:0] acc;
    acc = '0;
    for (int i = 0; i < N; i++) begin
      if (onehot[i]) begin
        acc = acc | IDX_W'(i);
      end
    end
    return acc;
  endfunction

  logic [N-1:0] mask_r;
  logic [N-1:0] req_hi;
  logic [N-1:0] fill_hi;
  logic [N-1:0] fill_all;
  logic [N-1:0] gnt_hi;
  logic [N-1:0] gnt_all;

  // requests above the last grant first
  assign req_hi = i_req & mask_r;
  assign fill_hi = fill_up(req_hi);
  assign fill_all = fill_up(i_req);
  assign gnt_hi = req_hi & ~(fill_hi << 1);
  assign gnt_all = i_req & ~(fill_all << 1);

  assign o_gnt = (|req_hi) ? gnt_hi : gnt_all;
  assign o_gnt_valid = |i_req;

  // grant index, encoded on both sides of the select to keep the select narrow
  assign o_gnt_idx = (|req_hi) ? encode(gnt_hi) : encode(gnt_all);

  // pointer moves past an accepted grant
  // The bits at and above a grant are the fill of the vector it was picked from, so the
  // fill is reused instead of filling the grant again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (i_advance && o_gnt_valid) begin
      mask_r <= ((|req_hi) ? fill_hi : fill_all) << 1;
    end
  end

  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt));
  a_gnt_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0);
  a_gnt_when_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> (|o_gnt));
  a_fill_of_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((|req_hi) ? fill_hi : fill_all) == fill_up(
      o_gnt
  ));
  a_advance_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_gnt_valid);

endmodule
