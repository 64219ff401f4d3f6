module bnt_trk_pool
  import bnt_pkg::*;
#(
    parameter  int NTRK = 128,
    localparam int TW   = $clog2(NTRK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation
    input  logic          i_alloc_go,
    output logic          o_free_vld,
    output logic [TW-1:0] o_free_idx,

    // release candidates and pin of the picked tracker
    input logic [NTRK-1:0] i_rel_cand,
    input logic            i_pin_valid,
    input logic [  TW-1:0] i_pin_idx,

    output logic          o_rel_valid,
    output logic [TW-1:0] o_rel_idx
);

  // lowest set bit, one-hot
  function automatic logic [NTRK-1:0] lowest(input logic [NTRK-1:0] vec);
    return vec & ~(vec - NTRK'(1));
  endfunction

  logic [NTRK-1:0] free_r;
  logic            pf_vld_r;
  logic [  TW-1:0] pf_idx_r;
  logic            pf_load;
  logic [NTRK-1:0] free_low;
  logic [  TW-1:0] free_pick;

  logic [NTRK-1:0] rel_cand;
  logic [NTRK-1:0] rel_gnt;
  logic            rel_gnt_vld;
  logic [  TW-1:0] rel_gnt_idx;
  logic            rel_vld_r;
  logic [  TW-1:0] rel_idx_r;
  logic            rel_kept;
  logic            pin_vld_r;
  logic [  TW-1:0] pin_idx_r;

  // The picked bit is cleared from the one-hot vector, not from its encoded index, which
  // keeps the encoder and a compare per tracker off the free vector's own path.
  assign free_low  = lowest(free_r);
  assign free_pick = TW'(vector_encode(VECTOR_W'(free_low), NTRK));
  assign pf_load   = !pf_vld_r || i_alloc_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r   <= {{(NTRK - 1) {1'b1}}, 1'b0};
      pf_vld_r <= 1'b1;
      pf_idx_r <= '0;
    end else begin
      for (int i = 0; i < NTRK; i++) begin
        if (pf_load && free_low[i]) begin
          free_r[i] <= 1'b0;
        end else if (o_rel_valid && (o_rel_idx == TW'(i))) begin
          free_r[i] <= 1'b1;
        end
      end
      if (pf_load) begin
        pf_vld_r <= |free_r;
        pf_idx_r <= free_pick;
      end
    end
  end

  assign o_free_vld = pf_vld_r;
  assign o_free_idx = pf_idx_r;

  // release pick, one cycle ahead
  // a pin in the pick cycle is not masked here, because it arrives too late for the
  // arbiter. It is registered and cancels the release instead.
  always_comb begin
    rel_cand = i_rel_cand;
    if (rel_vld_r) begin
      rel_cand[rel_idx_r] = 1'b0;
    end
  end

  bnt_rr_arb #(
      .N(NTRK)
  ) u_rel_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rel_cand),
      .i_advance  (rel_gnt_vld),
      .o_gnt      (rel_gnt),
      .o_gnt_valid(rel_gnt_vld),
      .o_gnt_idx  (rel_gnt_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_vld_r <= 1'b0;
      rel_idx_r <= '0;
      pin_vld_r <= 1'b0;
      pin_idx_r <= '0;
    end else begin
      rel_vld_r <= rel_gnt_vld;
      rel_idx_r <= rel_gnt_idx;
      pin_vld_r <= i_pin_valid;
      pin_idx_r <= i_pin_idx;
    end
  end

  // a pin in the pick or the release cycle keeps the tracker
  assign rel_kept = (i_pin_valid && (i_pin_idx == rel_idx_r)) ||
      (pin_vld_r && (pin_idx_r == rel_idx_r));
  assign o_rel_valid = rel_vld_r && !rel_kept;
  assign o_rel_idx = rel_idx_r;

  logic unused_gnt;
  assign unused_gnt = ^rel_gnt;

  // free pool invariants
  a_pf_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_vld_r |-> !free_r[pf_idx_r]);
  a_alloc_has_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_go |-> pf_vld_r);
  a_rel_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rel_valid |-> !free_r[o_rel_idx]);
  a_rel_not_prefetched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid && pf_vld_r |-> o_rel_idx != pf_idx_r);

endmodule
