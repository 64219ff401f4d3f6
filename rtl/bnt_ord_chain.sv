module bnt_ord_chain
  import bnt_pkg::*;
#(
    parameter int NTRK = NUM_TRK,
    parameter int NCHAIN = NUM_CHAIN,
    localparam int TW = $clog2(NTRK),
    localparam int CW = $clog2(NCHAIN)
) (
    input logic i_clk,
    input logic i_rst_n,

    // tracker state, the ready vector registered and the live check of this cycle
    input logic [NTRK-1:0] i_committed,
    input logic [NTRK-1:0] i_ready,
    input logic [NTRK-1:0] i_live,

    // allocation
    input logic          i_alloc_done,
    input logic [TW-1:0] i_alloc_idx,
    input logic [CW-1:0] i_alloc_chain,

    // chain heads
    output logic [NCHAIN-1:0] o_head_vld,
    output logic [    TW-1:0] o_head_idx   [NCHAIN],
    output logic [NCHAIN-1:0] o_head_ready,
    output logic [NCHAIN-1:0] o_head_live,
    output logic [  NTRK-1:0] o_head,
    output logic [  NTRK-1:0] o_head_onehot[NCHAIN],

    // the head of each set chain commits in this cycle, unless the commit is held
    input  logic [NCHAIN-1:0] i_take,
    input  logic              i_hold,
    output logic [  NTRK-1:0] o_unlink,

    // chain of a granted line
    input  logic [TW-1:0] i_grant_idx,
    output logic [CW-1:0] o_grant_chain
);

  // next state formed with the take, and with the take held
  localparam int STEPS = 2;
  localparam int STEP_TAKE = 0;
  localparam int STEP_HOLD = 1;

  logic [NCHAIN-1:0] vld_r;
  logic [NCHAIN-1:0] nvld_r;
  logic [NCHAIN-1:0] ready_r;
  logic [    TW-1:0] head_r       [NCHAIN];
  logic [    TW-1:0] nhead_r      [NCHAIN];
  logic [    TW-1:0] tail_r       [NCHAIN];
  logic [    TW-1:0] next_r       [  NTRK];
  logic [  NTRK-1:0] next_vld_r;
  logic [  NTRK-1:0] unlink_r;
  logic [  NTRK-1:0] head_vec_r;
  logic [    CW-1:0] chain_r      [  NTRK];

  logic [NCHAIN-1:0] append;
  logic [NCHAIN-1:0] hop;
  logic [NCHAIN-1:0] adv          [ STEPS];
  logic [NCHAIN-1:0] vld_nxt;
  logic [NCHAIN-1:0] nvld_nxt;
  logic [NCHAIN-1:0] ready_nxt;
  logic [NCHAIN-1:0] mv_vld;
  logic [NCHAIN-1:0] mv_nvld;
  logic [NCHAIN-1:0] mv_ready;
  logic [    TW-1:0] mv_head      [NCHAIN];
  logic [    TW-1:0] mv_nhead     [NCHAIN];
  logic [NCHAIN-1:0] st_vld;
  logic [NCHAIN-1:0] st_nvld;
  logic [NCHAIN-1:0] st_ready;
  logic [    TW-1:0] st_head      [NCHAIN];
  logic [    TW-1:0] st_nhead     [NCHAIN];
  logic [    TW-1:0] head_nxt     [NCHAIN];
  logic [    TW-1:0] nhead_nxt    [NCHAIN];
  logic [  NTRK-1:0] unlink_step  [ STEPS];
  logic [  NTRK-1:0] unlink_nxt;
  logic [  NTRK-1:0] head_vec;
  logic [  NTRK-1:0] head_vec_step[ STEPS];
  logic [  NTRK-1:0] head_vec_nxt;
  logic [  NTRK-1:0] head_onehot  [NCHAIN];
  logic [  NTRK-1:0] hop_in       [ STEPS];
  logic [ STEPS-1:0] alloc_head;
  logic              tail_vld;
  logic [    TW-1:0] tail_idx;

  // each chain's head as a one-hot vector
  // The head vector and each tracker's chain are registers, so the per-chain lookups of
  // tracker state are and-or trees that start at flops, with no decode of head_r.
  always_comb begin
    for (int c = 0; c < NCHAIN; c++) begin
      for (int i = 0; i < NTRK; i++) begin
        head_onehot[c][i] = head_vec_r[i] && (chain_r[i] == CW'(c));
      end
    end
  end

  // head moves and prefetched next head
  // Both outcomes are formed from registers first, and the late take only selects. The hold
  // arrives later still, so every next state is formed for both steps and it selects last.
  always_comb begin
    for (int c = 0; c < NCHAIN; c++) begin
      append[c] = i_alloc_done && (i_alloc_chain == CW'(c));
      hop[c] = |(head_onehot[c] & i_committed);
      adv[STEP_TAKE][c] = vld_r[c] && (hop[c] || i_take[c]);
      adv[STEP_HOLD][c] = vld_r[c] && hop[c];

      // head moves
      if (nvld_r[c]) begin
        mv_vld[c]  = 1'b1;
        mv_head[c] = nhead_r[c];
        if (next_vld_r[nhead_r[c]]) begin
          mv_nvld[c]  = 1'b1;
          mv_nhead[c] = next_r[nhead_r[c]];
        end else begin
          mv_nvld[c]  = append[c];
          mv_nhead[c] = i_alloc_idx;
        end
      end else begin
        mv_vld[c]   = append[c];
        mv_nvld[c]  = 1'b0;
        mv_head[c]  = i_alloc_idx;
        mv_nhead[c] = nhead_r[c];
      end
      mv_ready[c] = nvld_r[c] && i_ready[nhead_r[c]];

      // head stays
      st_vld[c]   = vld_r[c];
      st_nvld[c]  = nvld_r[c];
      st_head[c]  = head_r[c];
      st_nhead[c] = nhead_r[c];
      if (!vld_r[c]) begin
        st_vld[c]  = append[c];
        st_nvld[c] = 1'b0;
        st_head[c] = i_alloc_idx;
      end else if (!nvld_r[c] && append[c]) begin
        st_nvld[c]  = 1'b1;
        st_nhead[c] = i_alloc_idx;
      end
      st_ready[c] = |(head_onehot[c] & i_ready);

      vld_nxt[c] = i_hold ? (adv[STEP_HOLD][c] ? mv_vld[c] : st_vld[c]) :
          (adv[STEP_TAKE][c] ? mv_vld[c] : st_vld[c]);
      nvld_nxt[c] = i_hold ? (adv[STEP_HOLD][c] ? mv_nvld[c] : st_nvld[c]) :
          (adv[STEP_TAKE][c] ? mv_nvld[c] : st_nvld[c]);
      head_nxt[c] = i_hold ? (adv[STEP_HOLD][c] ? mv_head[c] : st_head[c]) :
          (adv[STEP_TAKE][c] ? mv_head[c] : st_head[c]);
      nhead_nxt[c] = i_hold ? (adv[STEP_HOLD][c] ? mv_nhead[c] : st_nhead[c]) :
          (adv[STEP_TAKE][c] ? mv_nhead[c] : st_nhead[c]);
      ready_nxt[c] = i_hold ? (adv[STEP_HOLD][c] ? mv_ready[c] : st_ready[c]) :
          (adv[STEP_TAKE][c] ? mv_ready[c] : st_ready[c]);
    end
  end

  // head vector, changed only by the chains that move
  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      unlink_step[k] = '0;
      hop_in[k] = '0;
      for (int c = 0; c < NCHAIN; c++) begin
        unlink_step[k] = unlink_step[k] | (head_onehot[c] & {NTRK{adv[k][c]}});
        if (adv[k][c] && nvld_r[c]) begin
          hop_in[k][nhead_r[c]] = 1'b1;
        end
      end
      alloc_head[k] = i_alloc_done &&
          (!vld_r[i_alloc_chain] || (adv[k][i_alloc_chain] && !nvld_r[i_alloc_chain]));
      head_vec_step[k] = (head_vec_r & ~unlink_step[k]) | hop_in[k];
      if (alloc_head[k]) begin
        head_vec_step[k][i_alloc_idx] = 1'b1;
      end
    end
  end

  assign unlink_nxt   = i_hold ? unlink_step[STEP_HOLD] : unlink_step[STEP_TAKE];
  assign head_vec_nxt = i_hold ? head_vec_step[STEP_HOLD] : head_vec_step[STEP_TAKE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_vec_r <= '0;
    end else begin
      head_vec_r <= head_vec_nxt;
    end
  end

  // chain registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r    <= '0;
      nvld_r   <= '0;
      ready_r  <= '0;
      unlink_r <= '0;
      for (int c = 0; c < NCHAIN; c++) begin
        head_r[c]  <= '0;
        nhead_r[c] <= '0;
        tail_r[c]  <= '0;
      end
    end else begin
      vld_r    <= vld_nxt;
      nvld_r   <= nvld_nxt;
      ready_r  <= ready_nxt;
      unlink_r <= unlink_nxt;
      for (int c = 0; c < NCHAIN; c++) begin
        head_r[c]  <= head_nxt[c];
        nhead_r[c] <= nhead_nxt[c];
        if (append[c]) begin
          tail_r[c] <= i_alloc_idx;
        end
      end
    end
  end

  // link behind the tail
  assign tail_vld = vld_r[i_alloc_chain];
  assign tail_idx = tail_r[i_alloc_chain];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_vld_r <= '0;
    end else if (i_alloc_done) begin
      if (tail_vld) begin
        next_vld_r[tail_idx] <= 1'b1;
      end
      next_vld_r[i_alloc_idx] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_done && tail_vld) begin
      next_r[tail_idx] <= i_alloc_idx;
    end
  end

  // chain of each tracker
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NTRK; i++) begin
        chain_r[i] <= '0;
      end
    end else if (i_alloc_done) begin
      chain_r[i_alloc_idx] <= i_alloc_chain;
    end
  end

  // heads decoded from the index registers, for the checks
  always_comb begin
    head_vec = '0;
    for (int c = 0; c < NCHAIN; c++) begin
      if (vld_r[c]) begin
        head_vec[head_r[c]] = 1'b1;
      end
    end
  end

  assign o_head = head_vec_r & ~i_committed;

  // the arbiter reads the registered flag, and the picked head is checked live after it
  always_comb begin
    for (int c = 0; c < NCHAIN; c++) begin
      o_head_live[c] = |(head_onehot[c] & i_live);
    end
  end

  assign o_head_ready = ready_r;

  assign o_head_vld = vld_r;
  assign o_head_onehot = head_onehot;
  assign o_head_idx = head_r;
  assign o_unlink = unlink_r;
  assign o_grant_chain = chain_r[i_grant_idx];

  // a new tracker is in no chain
  for (genvar c = 0; c < NCHAIN; c++) begin : g_chain_check
    a_alloc_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_done && vld_r[c] |-> head_r[c] != i_alloc_idx && tail_r[c] != i_alloc_idx);
    a_take_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take[c] && !i_hold |-> vld_r[c] && !i_committed[head_r[c]]);
    a_head_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_onehot[c] == (vld_r[c] ? (NTRK'(1) << head_r[c]) : '0));
    a_next_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vld_r[c] && nvld_r[c] |-> next_vld_r[head_r[c]] && next_r[head_r[c]] == nhead_r[c]);
  end

  a_head_vec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_vec_r == head_vec);
  a_heads_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      head_vec
  ) == $countones(
      vld_r
  ));

endmodule
