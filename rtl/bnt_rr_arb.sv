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

  logic [    N-1:0] mask_r;
  logic [    N-1:0] req_hi;
  logic [    N-1:0] gnt_hi;
  logic [    N-1:0] gnt_all;
  logic [IDX_W-1:0] idx;

  // requests above the last grant first
  assign req_hi = i_req & mask_r;
  assign gnt_hi = req_hi & ~(fill_up(req_hi) << 1);
  assign gnt_all = i_req & ~(fill_up(i_req) << 1);

  assign o_gnt = (|req_hi) ? gnt_hi : gnt_all;
  assign o_gnt_valid = |i_req;

  // grant index
  always_comb begin
    idx = '0;
    for (int i = 0; i < N; i++) begin
      if (o_gnt[i]) begin
        idx = idx | IDX_W'(i);
      end
    end
  end

  assign o_gnt_idx = idx;

  // pointer moves past an accepted grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (i_advance && o_gnt_valid) begin
      mask_r <= fill_up(o_gnt) << 1;
    end
  end

  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt));
  a_gnt_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0);
  a_gnt_when_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> (|o_gnt));
  a_advance_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_gnt_valid);

endmodule
