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

  // wide arbiters pick in groups of GROUP requests
  localparam int GROUP = 8;
  localparam int GROUP_W = $clog2(GROUP);
  localparam int NGRP = (N + GROUP - 1) / GROUP;
  localparam int NGRP_W = (NGRP > 1) ? $clog2(NGRP) : 1;
  localparam int NPAD = NGRP * GROUP;
  localparam bit GROUPED = N > 2 * GROUP;

  // bits at and above the lowest set bit, log depth
  function automatic logic [N-1:0] fill_up(input logic [N-1:0] vec);
    logic [N-1:0] acc;
    acc = vec;
    for (int s = 1; s < N; s = s * 2) begin
      acc = acc | (acc << s);
    end
    return acc;
  endfunction

  function automatic logic [GROUP-1:0] fill_group(input logic [GROUP-1:0] vec);
    logic [GROUP-1:0] acc;
    acc = vec;
    for (int s = 1; s < GROUP; s = s * 2) begin
      acc = acc | (acc << s);
    end
    return acc;
  endfunction

  function automatic logic [NGRP-1:0] fill_groups(input logic [NGRP-1:0] vec);
    logic [NGRP-1:0] acc;
    acc = vec;
    for (int s = 1; s < NGRP; s = s * 2) begin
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

  function automatic logic [GROUP_W-1:0] encode_group(input logic [GROUP-1:0] onehot);
    logic [GROUP_W-1:0] acc;
    acc = '0;
    for (int i = 0; i < GROUP; i++) begin
      if (onehot[i]) begin
        acc = acc | GROUP_W'(i);
      end
    end
    return acc;
  endfunction

  function automatic logic [NGRP_W-1:0] encode_groups(input logic [NGRP-1:0] onehot);
    logic [NGRP_W-1:0] acc;
    acc = '0;
    for (int i = 0; i < NGRP; i++) begin
      if (onehot[i]) begin
        acc = acc | NGRP_W'(i);
      end
    end
    return acc;
  endfunction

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

    assign fill_hi = fill_up(req_hi);
    assign fill_all = fill_up(i_req);
    assign gnt_hi = req_hi & ~(fill_hi << 1);
    assign gnt_all = i_req & ~(fill_all << 1);

    assign o_gnt = (|req_hi) ? gnt_hi : gnt_all;

    // grant index, encoded on both sides of the select to keep the select narrow
    assign o_gnt_idx = (|req_hi) ? encode(gnt_hi) : encode(gnt_all);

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
    logic [  GROUP-1:0] local_fill   [NGRP];
    logic [  GROUP-1:0] local_first  [NGRP];
    logic [   NGRP-1:0] top_fill_hi;
    logic [   NGRP-1:0] top_fill_all;
    logic               hi_any;
    logic [   NGRP-1:0] top_fill;
    logic [   NGRP-1:0] top_any;
    logic [   NGRP-1:0] top_win;
    logic [   NGRP-1:0] top_above;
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
      assign local_fill[k] = fill_group(grp_req);
      assign local_first[k] = grp_req & ~(local_fill[k] << 1);
    end

    // first group
    assign top_fill_hi = fill_groups(any_hi);
    assign top_fill_all = fill_groups(any_all);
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
          local_idx = local_idx | encode_group(local_first[k]);
        end
      end
    end

    assign top_idx = hi_any ? encode_groups(
        top_fill_hi & ~(top_fill_hi << 1)
    ) : encode_groups(
        top_fill_all & ~(top_fill_all << 1)
    );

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

  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt));
  a_gnt_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0);
  a_gnt_when_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> (|o_gnt));
  a_gnt_round_robin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gnt == ((|req_hi) ? (req_hi & ~(fill_up(
      req_hi
  ) << 1)) : (i_req & ~(fill_up(
      i_req
  ) << 1))));
  a_gnt_idx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> o_gnt_idx == encode(o_gnt));
  a_fill_of_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> mask_nxt == (fill_up(
      o_gnt
  ) << 1));
  a_advance_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_gnt_valid);

endmodule
