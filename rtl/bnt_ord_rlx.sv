module bnt_ord_rlx
  import bnt_pkg::*;
#(
    parameter  int NTRK = NUM_TRK,
    localparam int TW   = $clog2(NTRK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // relaxed lines ready to commit
    input logic [NTRK-1:0] i_cand,

    // live check of the picked line
    input  logic [NTRK-1:0] i_ok,
    output logic            o_valid,
    output logic [  TW-1:0] o_idx,
    output logic [NTRK-1:0] o_onehot,

    // the picked line commits in this cycle
    input logic i_take
);

  logic [NTRK-1:0] cand_r;
  logic [NTRK-1:0] pick_r;
  logic [NTRK-1:0] pick_req;
  logic [NTRK-1:0] pick_gnt;
  logic            pick_any;
  logic [  TW-1:0] unused_pick_idx;

  // candidates, less the line that commits now
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r <= '0;
    end else begin
      cand_r <= i_cand & ~(pick_r &{NTRK{i_take}});
    end
  end

  // pick, never the line already picked
  assign pick_req = cand_r & ~pick_r;

  bnt_rr_arb #(
      .N(NTRK)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pick_req),
      .i_advance  (pick_any),
      .o_gnt      (pick_gnt),
      .o_gnt_valid(pick_any),
      .o_gnt_idx  (unused_pick_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_r <= '0;
    end else begin
      pick_r <= pick_gnt;
    end
  end

  // picked line against live state
  assign o_valid  = |(pick_r & i_ok);
  assign o_idx    = TW'(vector_encode(VECTOR_W'(pick_r), NTRK));
  assign o_onehot = pick_r;

  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick_r));
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);

endmodule
