module bnt_feed_seq_timer
  import bnt_feed_pkg::*;
  import bnt_feed_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [   SKEW_W-1:0] i_skew_window,
    input logic [TIMEOUT_W-1:0] i_retx_timeout,

    // update from a decision
    input logic                 i_valid,
    input logic      [CH_W-1:0] i_ch,
    input timer_op_e            i_op,
    input logic                 i_settle,
    input logic                 i_quiet_clear,

    // arrival queues not empty
    input logic i_arr_valid[NUM_LINE],

    output logic [NUM_CH-1:0] o_on,
    output logic [NUM_CH-1:0] o_expired,
    output logic [NUM_CH-1:0] o_settled,
    output logic [NUM_CH-1:0] o_quiet
);

  // free-running time and the deadlines a timer started now would get
  logic [  TIME_W-1:0] now_r;
  logic [  TIME_W-1:0] skew_at_r;
  logic [  TIME_W-1:0] timeout_at_r;
  logic                skew_zero_r;
  logic                timeout_zero_r;

  // channel timers
  logic [  TIME_W-1:0] deadline_r     [NUM_CH];
  logic [  NUM_CH-1:0] on_r;
  logic [  NUM_CH-1:0] expired_r;

  // mode changes on their way to the lines
  logic [SETTLE_W-1:0] settle_r       [NUM_CH];
  logic [NUM_LINE-1:0] quiet_r        [NUM_CH];
  logic [NUM_LINE-1:0] arr_empty;

  logic [  NUM_CH-1:0] write;
  logic                start;
  logic                start_zero;
  logic [  TIME_W-1:0] start_at;

  // a deadline is now + window, taken from sums of the previous cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r          <= '0;
      skew_at_r      <= '0;
      timeout_at_r   <= '0;
      skew_zero_r    <= 1'b1;
      timeout_zero_r <= 1'b1;
    end else begin
      now_r          <= now_r + 1'b1;
      skew_at_r      <= now_r + 1'b1 + TIME_W'(i_skew_window);
      timeout_at_r   <= now_r + 1'b1 + TIME_W'(i_retx_timeout);
      skew_zero_r    <= (i_skew_window == '0);
      timeout_zero_r <= (i_retx_timeout == '0);
    end
  end

  assign start = (i_op == TIMER_SKEW) || (i_op == TIMER_TIMEOUT);
  assign start_zero = (i_op == TIMER_SKEW) ? skew_zero_r : timeout_zero_r;
  assign start_at = (i_op == TIMER_SKEW) ? skew_at_r : timeout_at_r;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      write[c] = i_valid && (i_ch == CH_W'(c));
    end
  end

  // A window of 0 expires at once, because its deadline is the current time and the
  // comparison is made only from the next cycle on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_r      <= '0;
      expired_r <= '0;
      for (int c = 0; c < NUM_CH; c++) begin
        deadline_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (write[c] && (i_op != TIMER_KEEP)) begin
          on_r[c]       <= start;
          expired_r[c]  <= start && start_zero;
          deadline_r[c] <= start_at;
        end else if (on_r[c] && (deadline_r[c] == now_r)) begin
          expired_r[c] <= 1'b1;
        end
      end
    end
  end

  // a channel that was turned off arms again only once both arrival queues were seen empty
  // after the change had reached the lines
  always_comb begin
    for (int l = 0; l < NUM_LINE; l++) begin
      arr_empty[l] = !i_arr_valid[l];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        settle_r[c] <= '0;
        quiet_r[c]  <= '1;
      end
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (write[c] && i_settle) begin
          settle_r[c] <= SETTLE_W'(VIEW_SETTLE);
        end else if (settle_r[c] != '0) begin
          settle_r[c] <= settle_r[c] - 1'b1;
        end
        if (write[c] && i_quiet_clear) begin
          quiet_r[c] <= '0;
        end else if (settle_r[c] == '0) begin
          quiet_r[c] <= quiet_r[c] | arr_empty;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      o_settled[c] = (settle_r[c] == '0);
      o_quiet[c]   = &quiet_r[c];
    end
  end

  assign o_on = on_r;
  assign o_expired = expired_r & on_r;

  a_expired_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (expired_r & ~on_r) == '0);
  a_quiet_clear_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_quiet_clear |-> i_settle);

endmodule
