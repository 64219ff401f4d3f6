module bnt_chain_map
  import bnt_pkg::*;
#(
    parameter int NCHAIN = NUM_CHAIN,
    localparam int CW = (NCHAIN > 1) ? $clog2(NCHAIN) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // aw lookup
    input  logic [   ID_W-1:0] i_aw_id,
    output logic               o_aw_ok,
    output logic [CHAIN_W-1:0] o_aw_chain,

    // aw accepted
    input logic               i_aw_take,
    input logic [BURST_W-1:0] i_aw_burst,

    // b accepted
    input logic               i_b_take,
    input logic [   ID_W-1:0] i_b_id,
    input logic [BURST_W-1:0] i_b_burst,

    // oldest open burst of each id
    output logic [NUM_BURST-1:0] o_head
);

  // id state
  logic [NUM_ID-1:0] mapped_r;
  logic [CW-1:0] chain_r[NUM_ID];
  logic [BURST_W-1:0] tail_r[NUM_ID];

  // chain pool
  logic [NCHAIN-1:0] used_r;
  logic [CW-1:0] free_chain;
  logic free_any;

  // burst order per id
  logic [BURST_W-1:0] next_r[NUM_BURST];
  logic [NUM_BURST-1:0] head_r;

  logic aw_mapped;
  logic b_last;
  logic b_same_aw;
  logic aw_append;

  // lowest free chain
  always_comb begin
    free_chain = '0;
    free_any   = 1'b0;
    for (int c = NCHAIN - 1; c >= 0; c--) begin
      if (!used_r[c]) begin
        free_chain = CW'(c);
        free_any   = 1'b1;
      end
    end
  end

  assign aw_mapped = mapped_r[i_aw_id];
  assign o_aw_ok = aw_mapped || free_any;
  assign o_aw_chain = CHAIN_W'(aw_mapped ? chain_r[i_aw_id] : free_chain);

  // the id stays open when an aw on it arrives with its last b
  assign b_last = i_b_take && (tail_r[i_b_id] == i_b_burst);
  assign b_same_aw = i_aw_take && (i_aw_id == i_b_id);
  assign aw_append = i_aw_take && aw_mapped && !(b_last && b_same_aw);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mapped_r <= '0;
      used_r   <= '0;
      head_r   <= '0;
    end else begin
      if (i_b_take) begin
        head_r[i_b_burst] <= 1'b0;
        if (!b_last) begin
          head_r[next_r[i_b_burst]] <= 1'b1;
        end else if (!b_same_aw) begin
          mapped_r[i_b_id] <= 1'b0;
          used_r[chain_r[i_b_id]] <= 1'b0;
        end
      end
      if (i_aw_take) begin
        if (!aw_mapped) begin
          mapped_r[i_aw_id]  <= 1'b1;
          used_r[free_chain] <= 1'b1;
        end
        if (!aw_append) begin
          head_r[i_aw_burst] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_aw_take) begin
      tail_r[i_aw_id] <= i_aw_burst;
      if (!aw_mapped) begin
        chain_r[i_aw_id] <= free_chain;
      end
      if (aw_append) begin
        next_r[tail_r[i_aw_id]] <= i_aw_burst;
      end
    end
  end

  assign o_head = head_r;

  // chain count fits the segment field
  if (NCHAIN > (1 << CHAIN_W)) begin : g_chain_check
    $error("NCHAIN exceeds the chain field");
  end

  a_aw_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_take |-> o_aw_ok);
  a_b_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_take |-> mapped_r[i_b_id]);
  a_b_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_take |-> head_r[i_b_burst]);
  a_aw_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_take |-> !head_r[i_aw_burst]);

  // a mapped id owns its chain
  a_chain_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_aw_take && aw_mapped |-> used_r[chain_r[i_aw_id]]);

  // one chain and one head burst for every mapped id
  a_chain_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      used_r
  ) == $countones(
      mapped_r
  ));
  a_head_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      head_r
  ) == $countones(
      mapped_r
  ));

endmodule
