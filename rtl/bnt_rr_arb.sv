module bnt_rr_arb
  import bnt_pkg::*;
#(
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

  // wide arbiters pick in groups of GROUP requests
  localparam int GROUP = 8;
  localparam int GROUP_W = $clog2(GROUP);
  localparam int NGRP = (N + GROUP - 1) / GROUP;
  localparam int NGRP_W = (NGRP > 1) ? $clog2(NGRP) : 1;
  localparam int NPAD = NGRP * GROUP;
  localparam bit GROUPED = N > 2 * GROUP;

  if (N > VECTOR_W) begin : g_param_check
    $error("bnt_rr_arb: more requests than the vector helpers take");
  end

  logic [N-1:0] mask_r;
  logic [N-1:0] mask_nxt;
  logic [N-1:0] req_hi;

  // requests above the last grant first
  assign req_hi = i_req & mask_r;
  assign o_gnt_valid = |i_req;

  if (!GROUPED) begin : g_flat
    logic [N-1:0] fill_hi;
    logic [N-1:0] fill_all;
    logic [N-1:0] gnt_hi;
    logic [N-1:0] gnt_all;
    logic [IDX_W-1:0] idx_hi;
    logic [IDX_W-1:0] idx_all;

    assign fill_hi = N'(vector_fill_up(VECTOR_W'(req_hi), N));
    assign fill_all = N'(vector_fill_up(VECTOR_W'(i_req), N));
    assign gnt_hi = req_hi & ~(fill_hi << 1);
    assign gnt_all = i_req & ~(fill_all << 1);

    assign o_gnt = (|req_hi) ? gnt_hi : gnt_all;

    // grant index, encoded on both sides of the select to keep the select narrow
    assign idx_hi = IDX_W'(vector_encode(VECTOR_W'(gnt_hi), N));
    assign idx_all = IDX_W'(vector_encode(VECTOR_W'(gnt_all), N));
    assign o_gnt_idx = (|req_hi) ? idx_hi : idx_all;

    // The bits at and above a grant are the fill of the vector it was picked from, so the
    // fill is reused instead of filling the grant again.
    assign mask_nxt = ((|req_hi) ? fill_hi : fill_all) << 1;
  end else begin : g_grouped
    // The same round robin as one flat pick, found as the first group with a request and
    // the first request in it. Every select then drives one group or the group vector,
    // instead of a single select that drives all N bits late in the cycle.
    logic [   NPAD-1:0] req_hi_pad;
    logic [   NPAD-1:0] req_all_pad;
    logic [   NPAD-1:0] gnt_pad;
    logic [   NPAD-1:0] mask_pad;
    logic [   NGRP-1:0] any_hi;
    logic [   NGRP-1:0] any_all;
    logic [  GROUP-1:0] local_fill    [NGRP];
    logic [  GROUP-1:0] local_first   [NGRP];
    logic [   NGRP-1:0] top_fill_hi;
    logic [   NGRP-1:0] top_fill_all;
    logic               hi_any;
    logic [   NGRP-1:0] top_fill;
    logic [   NGRP-1:0] top_any;
    logic [   NGRP-1:0] top_win;
    logic [   NGRP-1:0] top_above;
    logic [   NGRP-1:0] top_first_hi;
    logic [   NGRP-1:0] top_first_all;
    logic [ NGRP_W-1:0] top_idx_hi;
    logic [ NGRP_W-1:0] top_idx_all;
    logic [ NGRP_W-1:0] top_idx;
    logic [GROUP_W-1:0] local_idx;

    assign req_hi_pad  = NPAD'(req_hi);
    assign req_all_pad = NPAD'(i_req);

    // first request in each group, from the masked requests if the group has one
    for (genvar k = 0; k < NGRP; k++) begin : g_group
      logic [GROUP-1:0] grp_hi;
      logic [GROUP-1:0] grp_all;
      logic [GROUP-1:0] grp_req;

      assign grp_hi = req_hi_pad[k*GROUP+:GROUP];
      assign grp_all = req_all_pad[k*GROUP+:GROUP];
      assign any_hi[k] = |grp_hi;
      assign any_all[k] = |grp_all;
      assign grp_req = any_hi[k] ? grp_hi : grp_all;
      assign local_fill[k] = GROUP'(vector_fill_up(VECTOR_W'(grp_req), GROUP));
      assign local_first[k] = grp_req & ~(local_fill[k] << 1);
    end

    // first group
    assign top_fill_hi = NGRP'(vector_fill_up(VECTOR_W'(any_hi), NGRP));
    assign top_fill_all = NGRP'(vector_fill_up(VECTOR_W'(any_all), NGRP));
    assign hi_any = |any_hi;
    assign top_fill = hi_any ? top_fill_hi : top_fill_all;
    assign top_any = hi_any ? any_hi : any_all;
    assign top_win = top_any & ~(top_fill << 1);
    assign top_above = top_fill << 1;

    // grant and the bits above it
    for (genvar k = 0; k < NGRP; k++) begin : g_merge
      assign gnt_pad[k*GROUP+:GROUP] = local_first[k] & {GROUP{top_win[k]}};
      assign mask_pad[k*GROUP+:GROUP] = {GROUP{top_above[k]}} |
          ((local_fill[k] << 1) & {GROUP{top_win[k]}});
    end

    always_comb begin
      local_idx = '0;
      for (int k = 0; k < NGRP; k++) begin
        if (top_win[k]) begin
          local_idx = local_idx | GROUP_W'(vector_encode(VECTOR_W'(local_first[k]), GROUP));
        end
      end
    end

    assign top_first_hi = top_fill_hi & ~(top_fill_hi << 1);
    assign top_first_all = top_fill_all & ~(top_fill_all << 1);
    assign top_idx_hi = NGRP_W'(vector_encode(VECTOR_W'(top_first_hi), NGRP));
    assign top_idx_all = NGRP_W'(vector_encode(VECTOR_W'(top_first_all), NGRP));
    assign top_idx = hi_any ? top_idx_hi : top_idx_all;

    assign o_gnt = gnt_pad[N-1:0];
    assign o_gnt_idx = IDX_W'({top_idx, local_idx});
    assign mask_nxt = mask_pad[N-1:0];

    logic unused_pad;
    assign unused_pad = ^{gnt_pad, mask_pad};
  end

  // pointer moves past an accepted grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
    end else if (i_advance && o_gnt_valid) begin
      mask_r <= mask_nxt;
    end
  end

  // one flat round robin, the reference of every pick
  logic [    N-1:0] flat_fill_hi;
  logic [    N-1:0] flat_fill_all;
  logic [    N-1:0] flat_gnt;
  logic [    N-1:0] gnt_fill;
  logic [IDX_W-1:0] gnt_idx;

  assign flat_fill_hi = N'(vector_fill_up(VECTOR_W'(req_hi), N));
  assign flat_fill_all = N'(vector_fill_up(VECTOR_W'(i_req), N));
  assign flat_gnt = (|req_hi) ? (req_hi & ~(flat_fill_hi << 1)) : (i_req & ~(flat_fill_all << 1));
  assign gnt_fill = N'(vector_fill_up(VECTOR_W'(o_gnt), N));
  assign gnt_idx = IDX_W'(vector_encode(VECTOR_W'(o_gnt), N));

  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt));
  a_gnt_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0);
  a_gnt_when_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> (|o_gnt));
  a_gnt_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gnt == flat_gnt);
  a_gnt_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> o_gnt_idx == gnt_idx);
  a_fill_of_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> mask_nxt == (gnt_fill << 1));
  a_advance_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_gnt_valid);

endmodule
