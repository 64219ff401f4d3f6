module bnt_axi_btab
  import bnt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // aw accepted
    input  logic               i_aw_take,
    input  logic [   ID_W-1:0] i_aw_id,
    output logic               o_free_ok,
    output logic [BURST_W-1:0] o_free_idx,

    // segment allocated
    input logic               i_alloc_valid,
    input logic [BURST_W-1:0] i_alloc_burst,
    input logic               i_alloc_last,

    // line events
    input logic               i_commit_valid,
    input logic [BURST_W-1:0] i_commit_burst,
    input logic               i_post_valid,
    input logic [BURST_W-1:0] i_post_burst,

    // poisoned w beat
    input logic               i_poison_valid,
    input logic [BURST_W-1:0] i_poison_burst,

    // per-id order
    input logic [NUM_BURST-1:0] i_head,

    // b
    output logic               o_bvalid,
    input  logic               i_bready,
    output logic [   ID_W-1:0] o_bid,
    output logic [        1:0] o_bresp,
    output logic               o_b_take,
    output logic [   ID_W-1:0] o_b_id,
    output logic [BURST_W-1:0] o_b_burst,
    output logic               o_berr_ev,

    // reads waiting on writes
    input  logic [     ID_W-1:0] i_ar_id,
    output logic [NUM_BURST-1:0] o_ar_wait,
    output logic [NUM_BURST-1:0] o_ucmt
);

  // lines of one burst, up to 257 for an unaligned 256-beat INCR
  localparam int LCNT_W = LEN_W + 1;

  // burst entries
  logic [NUM_BURST-1:0] vld_r;
  logic [ID_W-1:0] id_r[NUM_BURST];
  logic [NUM_BURST-1:0] split_r;
  logic [NUM_BURST-1:0] poison_r;
  logic [LCNT_W-1:0] ucnt_r[NUM_BURST];
  logic [LCNT_W-1:0] pcnt_r[NUM_BURST];
  logic [NUM_BURST-1:0] commit_hit_r;
  logic [NUM_BURST-1:0] none_left_r;
  logic [NUM_BURST-1:0] one_left_r;
  logic [NUM_BURST-1:0] pdone_r;
  logic [NUM_BURST-1:0] bsel_r;

  // b register
  logic bvalid_r;
  logic [ID_W-1:0] bid_r;
  logic bpoison_r;
  logic [BURST_W-1:0] bidx_r;

  logic [NUM_BURST-1:0] free_vec;
  logic [NUM_BURST-1:0] alloc_hit;
  logic [NUM_BURST-1:0] split_nxt;
  logic [LCNT_W-1:0] ucnt_nxt[NUM_BURST];
  logic [NUM_BURST-1:0] commit_hit;
  logic [NUM_BURST-1:0] cdone;
  logic [LCNT_W-1:0] pcnt_nxt[NUM_BURST];

  logic [NUM_BURST-1:0] cand;
  logic [NUM_BURST-1:0] gnt;
  logic gnt_valid;
  logic [BURST_W-1:0] gnt_idx;
  logic b_load;
  logic b_take;

  // lowest free entry
  assign free_vec   = ~vld_r & ~(NUM_BURST'(vector_fill_up(VECTOR_W'(~vld_r), NUM_BURST)) << 1);
  assign o_free_ok  = !(&vld_r);
  assign o_free_idx = BURST_W'(vector_encode(VECTOR_W'(free_vec), NUM_BURST));

  // entry update
  // the commit burst arrives late, so its decode is registered and ucnt_r takes it a cycle
  // later, with the done flag of either outcome of that pending commit kept ready
  always_comb begin
    for (int b = 0; b < NUM_BURST; b++) begin
      alloc_hit[b] = i_alloc_valid && (i_alloc_burst == BURST_W'(b));
      split_nxt[b] = split_r[b] || (alloc_hit[b] && i_alloc_last);
      commit_hit[b] = i_commit_valid && (i_commit_burst == BURST_W'(b));
      ucnt_nxt[b] = ucnt_r[b] + LCNT_W'(alloc_hit[b]) - LCNT_W'(commit_hit_r[b]);
      cdone[b] = commit_hit_r[b] ? one_left_r[b] : none_left_r[b];
      pcnt_nxt[b] = pcnt_r[b] + LCNT_W'(alloc_hit[b])
          - LCNT_W'(i_post_valid && (i_post_burst == BURST_W'(b)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
      split_r <= '0;
      poison_r <= '0;
      commit_hit_r <= '0;
      none_left_r <= '0;
      one_left_r <= '0;
      pdone_r <= '0;
      bsel_r <= '0;
      for (int b = 0; b < NUM_BURST; b++) begin
        ucnt_r[b] <= '0;
        pcnt_r[b] <= '0;
      end
    end else begin
      commit_hit_r <= commit_hit;
      for (int b = 0; b < NUM_BURST; b++) begin
        if (i_aw_take && free_vec[b]) begin
          vld_r[b] <= 1'b1;
        end
        if (b_take && (bidx_r == BURST_W'(b))) begin
          vld_r[b] <= 1'b0;
          split_r[b] <= 1'b0;
          poison_r[b] <= 1'b0;
          none_left_r[b] <= 1'b0;
          one_left_r[b] <= 1'b0;
          pdone_r[b] <= 1'b0;
          bsel_r[b] <= 1'b0;
        end else begin
          split_r[b] <= split_nxt[b];
          ucnt_r[b] <= ucnt_nxt[b];
          pcnt_r[b] <= pcnt_nxt[b];
          none_left_r[b] <= split_nxt[b] && (ucnt_nxt[b] == '0);
          one_left_r[b] <= split_nxt[b] && (ucnt_nxt[b] == LCNT_W'(1));
          pdone_r[b] <= split_nxt[b] && (pcnt_nxt[b] == '0);
          if (i_poison_valid && (i_poison_burst == BURST_W'(b))) begin
            poison_r[b] <= 1'b1;
          end
          if (b_load && gnt[b]) begin
            bsel_r[b] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BURST; b++) begin
      if (i_aw_take && free_vec[b]) begin
        id_r[b] <= i_aw_id;
      end
    end
  end

  // b in per-id order, round robin across ids
  assign cand   = pdone_r & i_head & ~bsel_r;
  assign b_load = !bvalid_r || i_bready;
  assign b_take = bvalid_r && i_bready;

  bnt_rr_arb #(
      .N(NUM_BURST)
  ) u_barb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (cand),
      .i_advance  (b_load && gnt_valid),
      .o_gnt      (gnt),
      .o_gnt_valid(gnt_valid),
      .o_gnt_idx  (gnt_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
    end else if (b_load) begin
      bvalid_r <= gnt_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_load && gnt_valid) begin
      bidx_r <= gnt_idx;
      bid_r <= id_r[gnt_idx];
      bpoison_r <= poison_r[gnt_idx];
    end
  end

  // closed while i_rst_n is low, as the table is reset at the next edge
  assign o_bvalid = bvalid_r && i_rst_n;
  assign o_bid = bid_r;
  assign o_bresp = bpoison_r ? RESP_SLVERR : RESP_OKAY;
  assign o_b_take = b_take;
  assign o_b_id = bid_r;
  assign o_b_burst = bidx_r;
  assign o_berr_ev = b_take && bpoison_r;

  // open bursts of the read's id, an aw of this cycle included
  always_comb begin
    for (int b = 0; b < NUM_BURST; b++) begin
      o_ucmt[b] = vld_r[b] && !cdone[b];
      o_ar_wait[b] = o_ucmt[b] && (id_r[b] == i_ar_id);
    end
    if (i_aw_take && (i_aw_id == i_ar_id)) begin
      o_ar_wait = o_ar_wait | free_vec;
    end
  end

  a_aw_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_take |-> o_free_ok);
  a_free_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(free_vec));
  a_free_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_ok == (free_vec != '0));
  a_alloc_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> vld_r[i_alloc_burst] && !split_r[i_alloc_burst]);
  a_commit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_commit_valid |-> vld_r[i_commit_burst] &&
      (ucnt_r[i_commit_burst] > LCNT_W'(commit_hit_r[i_commit_burst])));
  a_post_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_post_valid |-> vld_r[i_post_burst] && (pcnt_r[i_post_burst] != '0));
  a_poison_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_poison_valid |-> vld_r[i_poison_burst]);
  a_b_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bvalid_r |-> vld_r[bidx_r] && pdone_r[bidx_r] && bsel_r[bidx_r]);

  // a burst leaves the table with its counts at zero, and a free entry holds no flags
  a_free_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_take |-> (ucnt_r[bidx_r] == '0) && (pcnt_r[bidx_r] == '0) && !commit_hit_r[bidx_r]);
  a_free_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((split_r | poison_r | none_left_r | one_left_r | pdone_r | bsel_r) & ~vld_r) == '0);

  // a burst posts after it commits, and one burst at a time sits in the b register
  a_done_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((cdone & ~split_r) == '0) && ((pdone_r & ~cdone) == '0) && ((bsel_r & ~pdone_r) == '0));
  a_bsel_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bsel_r));
  a_bsel_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bsel_r != '0) |-> bvalid_r);

  // b held until taken
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && bvalid_r && !i_bready |=> bvalid_r && $stable(
      {bid_r, bpoison_r, bidx_r}
  ));

endmodule
