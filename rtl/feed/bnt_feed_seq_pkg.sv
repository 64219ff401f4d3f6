package bnt_feed_seq_pkg;

  import bnt_feed_pkg::*;

  // sources of a decision
  typedef enum logic [1:0] {
    EV_ARR_A   = 2'd0,
    EV_ARR_B   = 2'd1,
    EV_SERVICE = 2'd2,
    EV_TIMER   = 2'd3
  } ev_src_e;

  localparam int NUM_SRC = 4;

  // cycles that a mode change takes to reach the lines
  localparam int VIEW_SETTLE = 8;
  localparam int SETTLE_W = $clog2(VIEW_SETTLE + 1);

  // free-running time of the channel timers
  localparam int TIME_W = (SKEW_W > TIMEOUT_W) ? SKEW_W : TIMEOUT_W;

  // output queues of the sequencer
  localparam int OUT_DEPTH = 4;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // one held packet
  typedef struct packed {
    logic [SEQ_W-1:0]     seq;
    logic [SEQ_W-1:0]     seq_end;
    logic [MSG_CNT_W-1:0] count;
    logic [PAY_W-1:0]     pay_bytes;
    logic [CELL_W-1:0]    first_cell;
    logic [NCELL_W-1:0]   cells;
  } hold_desc_t;

  // channel state kept in registers
  typedef struct packed {
    mode_e                          mode;
    logic [SEQ_W-1:0]               expected;
    logic [NUM_LINE-1:0][SEQ_W-1:0] line_end;
    logic                           end_valid;
    logic [SEQ_W-1:0]               end_seq;
    logic [RETRY_W-1:0]             retry;
    logic [HELD_W-1:0]              held;
    logic [SESSION_W-1:0]           session;
    logic                           learned;
    logic                           pending;
  } ch_state_t;

  // timer of a channel as the decision sees it
  typedef struct packed {
    logic on;
    logic expired;
  } timer_view_t;

  // timer update from a decision
  typedef enum logic [1:0] {
    TIMER_KEEP    = 2'd0,
    TIMER_STOP    = 2'd1,
    TIMER_SKEW    = 2'd2,
    TIMER_TIMEOUT = 2'd3
  } timer_op_e;

endpackage
