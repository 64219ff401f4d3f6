module bnt_trk_cam
  import bnt_pkg::*;
#(
    parameter  int NTRK = 128,
    localparam int TW   = $clog2(NTRK)
) (
    input logic i_clk,
    input logic i_rst_n,

    // tracker table
    input logic [LADDR_W-1:0] i_laddr[NTRK],
    input logic [   NTRK-1:0] i_act,
    input logic [   NTRK-1:0] i_tail,
    input logic [   NTRK-1:0] i_wait,

    // allocation
    input  logic               i_alloc_valid,
    output logic               o_alloc_ready,
    input  logic [LADDR_W-1:0] i_alloc_laddr,
    input  logic               i_free_vld,
    input  logic [     TW-1:0] i_free_idx,

    // read lookup
    input  logic               i_rlook_valid,
    output logic               o_rlook_ready,
    input  logic [LADDR_W-1:0] i_rlook_laddr,
    output logic               o_rlook_done,
    output logic               o_rlook_hit,
    output logic [     TW-1:0] o_rlook_idx,

    // snoop port
    input  logic               i_scam_valid,
    input  logic [LADDR_W-1:0] i_scam_laddr,
    output logic [   NTRK-1:0] o_scam_match,

    // release in this cycle
    input logic          i_rel_valid,
    input logic [TW-1:0] i_rel_idx,

    // link decision of the allocation one cycle back
    output logic            o_link_valid,
    output logic [  TW-1:0] o_link_idx,
    output logic            o_link_hit,
    output logic [  TW-1:0] o_link_pred,
    output logic [NTRK-1:0] o_tail_clr
);

  localparam int TURN_W = 2;
  localparam logic [TURN_W-1:0] TURN_WAIT = TURN_W'(3);

  logic [ TURN_W-1:0] read_wait_r;
  logic               read_turn;
  logic               alloc_go;
  logic               rlook_go;

  logic [LADDR_W-1:0] key;
  logic [   NTRK-1:0] key_eq;
  logic               fwd;
  logic [   NTRK-1:0] s1_vec;

  logic               p1_vld_r;
  logic               p1_alloc_r;
  logic [   NTRK-1:0] p1_vec_r;
  logic [LADDR_W-1:0] p1_laddr_r;
  logic [     TW-1:0] p1_idx_r;
  logic [   NTRK-1:0] p1_live;

  logic               look_done_r;
  logic               look_hit_r;
  logic [     TW-1:0] look_idx_r;

  logic [   NTRK-1:0] snp_eq;
  logic [   NTRK-1:0] scam_r;

  // port turns, reads go after three lost cycles
  assign read_turn = (read_wait_r == TURN_WAIT) && i_rlook_valid;
  assign o_alloc_ready = i_free_vld && !read_turn;
  assign alloc_go = i_alloc_valid && o_alloc_ready;
  assign o_rlook_ready = !alloc_go;
  assign rlook_go = i_rlook_valid && o_rlook_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_wait_r <= '0;
    end else if (rlook_go) begin
      read_wait_r <= '0;
    end else if (i_rlook_valid && (read_wait_r != TURN_WAIT)) begin
      read_wait_r <= read_wait_r + TURN_W'(1);
    end
  end

  // stage 1, compare
  assign key = alloc_go ? i_alloc_laddr : i_rlook_laddr;

  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      key_eq[i] = i_act[i] && (i_laddr[i] == key);
    end
  end

  // the allocation in stage 2 is younger than any tail in the table
  assign fwd = p1_vld_r && p1_alloc_r && (p1_laddr_r == i_alloc_laddr);

  always_comb begin
    s1_vec = '0;
    if (alloc_go && fwd) begin
      s1_vec[p1_idx_r] = 1'b1;
    end else if (alloc_go) begin
      s1_vec = key_eq & i_tail;
    end else begin
      s1_vec = key_eq & ~i_wait;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_vld_r   <= 1'b0;
      p1_alloc_r <= 1'b0;
    end else begin
      p1_vld_r   <= alloc_go || rlook_go;
      p1_alloc_r <= alloc_go;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_vec_r   <= s1_vec;
    p1_laddr_r <= i_alloc_laddr;
    p1_idx_r   <= i_free_idx;
  end

  // stage 2, reduce and link
  always_comb begin
    p1_live = p1_vec_r & i_act;
    if (i_rel_valid) begin
      p1_live[i_rel_idx] = 1'b0;
    end
  end

  assign o_link_valid = p1_vld_r && p1_alloc_r;
  assign o_link_idx   = p1_idx_r;
  assign o_link_hit   = |p1_live;
  assign o_link_pred  = TW'(vector_encode(VECTOR_W'(p1_vec_r), NTRK));
  assign o_tail_clr   = o_link_valid ? p1_live : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_done_r <= 1'b0;
    end else begin
      look_done_r <= p1_vld_r && !p1_alloc_r;
    end
  end

  always_ff @(posedge i_clk) begin
    look_hit_r <= |p1_vec_r;
    look_idx_r <= TW'(vector_encode(VECTOR_W'(p1_vec_r), NTRK));
  end

  assign o_rlook_done = look_done_r;
  assign o_rlook_hit  = look_hit_r;
  assign o_rlook_idx  = look_idx_r;

  // snoop port
  always_comb begin
    for (int i = 0; i < NTRK; i++) begin
      snp_eq[i] = i_act[i] && (i_laddr[i] == i_scam_laddr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scam_r <= '0;
    end else begin
      scam_r <= i_scam_valid ? snp_eq : '0;
    end
  end

  assign o_scam_match = scam_r;

  // one tail and one active tracker per line
  a_tail_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_go && !fwd |-> $onehot0(
      key_eq & i_tail
  ));
  a_look_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rlook_go |-> $onehot0(key_eq & ~i_wait));
  a_stage_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_vld_r |-> $onehot0(p1_vec_r));
  a_one_port_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(alloc_go && rlook_go));
  a_read_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_turn |-> rlook_go);

endmodule
