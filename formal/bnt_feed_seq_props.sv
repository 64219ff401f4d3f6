// ports carry the unit's own names, so a bind connects them with .*
module bnt_feed_seq_props
  import bnt_feed_pkg::*;
  import bnt_feed_seq_pkg::*;
#(
    parameter int BOUND_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // settings
    input global_cfg_t i_global,
    input ch_cfg_t     i_ch_cfg[NUM_CH],

    // arrivals of both lines
    input logic     i_arr_valid[NUM_LINE],
    input logic     o_arr_ready[NUM_LINE],
    input arrival_t i_arr      [NUM_LINE],

    // channel status
    input ch_status_t o_ch_status[NUM_CH],

    // packets to free
    input logic i_free_ready[NUM_LINE],

    // records, as the record queue takes them and as they leave
    input logic    out_rec_valid_r,
    input record_t rec_push,
    input logic    i_rec_ready,

    // retransmission requests
    input logic i_req_ready
);

  // the bound's constant for one expiry and the retries it can take
  localparam int W = 48 * (3 * NUM_CH + 14) + NUM_CH;
  localparam int MAX_RETRIES = 1 << RETRY_W;

  // the environment of the sequencer
  logic            rst_prev_r;
  logic [NUM_LINE-1:0] arr_wait_r;
  arrival_t        arr_r          [NUM_LINE];
  logic [NUM_LINE-1:0] arr_ok;
  logic [NUM_LINE-1:0] arr_stable;

  always_ff @(posedge i_clk) begin
    rst_prev_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LINE; l++) begin
      arr_r[l] <= i_arr[l];
      if (!i_rst_n) begin
        arr_wait_r[l] <= 1'b0;
      end else begin
        arr_wait_r[l] <= i_arr_valid[l] && !o_arr_ready[l];
      end
    end
  end

  // a data packet ends after its count, without passing the top of the sequence space
  always_comb begin
    for (int l = 0; l < NUM_LINE; l++) begin
      arr_ok[l] = !i_arr_valid[l] || (i_arr[l].kind == ARR_DROP) ||
          ((i_arr[l].kind == ARR_DATA) ? ((i_arr[l].count != '0) &&
          (i_arr[l].seq_end == i_arr[l].seq + SEQ_W'(i_arr[l].count)) &&
          (i_arr[l].seq_end > i_arr[l].seq)) : (i_arr[l].seq_end == i_arr[l].seq));
      arr_stable[l] = !arr_wait_r[l] || (i_arr_valid[l] && (i_arr[l] == arr_r[l]));
    end
  end

  // shadow of every channel's E, moved only by the records that the queue takes
  logic [NUM_CH-1:0]            synced_r;
  logic [NUM_CH-1:0]            ended_r;
  logic [NUM_CH-1:0][SEQ_W-1:0] exp_r;
  mode_e                        mode_r    [NUM_CH];
  logic [NUM_CH-1:0]            start;
  logic [NUM_CH-1:0]            learned;
  logic [NUM_CH-1:0]            push_here;
  logic [NUM_CH-1:0]            tile_ok;
  logic [SEQ_W-1:0]             rec_first;
  logic [SEQ_W-1:0]             rec_next;

  assign rec_first = rec_push.seq + SEQ_W'(rec_push.skip);
  assign rec_next = (rec_push.rtype == REC_GAP) ? rec_push.seq + rec_push.lost_count :
      rec_push.seq + SEQ_W'(rec_push.count);

  // A channel armed without learning starts at the E that its status shows. A learning
  // channel's first packet is decided in the cycle before its status leaves ARMED, so its
  // record, if any, is taken by the queue in that cycle and ends at the E shown.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      push_here[c] = out_rec_valid_r && (rec_push.ch == CH_W'(c));
      start[c] = (mode_r[c] == MODE_OFF) && (o_ch_status[c].mode == MODE_RUN);
      learned[c] = (mode_r[c] == MODE_ARMED) && (o_ch_status[c].mode != MODE_ARMED) &&
          (o_ch_status[c].mode != MODE_OFF);
      tile_ok[c] = 1'b1;
      if (push_here[c] && learned[c]) begin
        tile_ok[c] = (rec_push.rtype == REC_END) || ((rec_push.rtype == REC_DATA) &&
            (rec_push.skip == '0) && (rec_next == o_ch_status[c].expected));
      end else if (push_here[c] && synced_r[c]) begin
        case (rec_push.rtype)
          REC_DATA: begin
            tile_ok[c] = !ended_r[c] && (rec_first == exp_r[c]) &&
                (rec_push.skip < rec_push.count);
          end
          REC_GAP: begin
            tile_ok[c] = !ended_r[c] && (rec_push.seq == exp_r[c]) &&
                (rec_push.lost_seq == exp_r[c]) && (rec_push.lost_count != '0);
          end
          REC_END: begin
            tile_ok[c] = !ended_r[c] && (rec_push.seq <= exp_r[c]);
          end
          default: begin
            tile_ok[c] = 1'b0;
          end
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      mode_r[c] <= o_ch_status[c].mode;
      if (!i_rst_n || (o_ch_status[c].mode == MODE_OFF) ||
          (o_ch_status[c].mode == MODE_ARMED)) begin
        synced_r[c] <= 1'b0;
        ended_r[c]  <= 1'b0;
        exp_r[c]    <= '0;
      end else if (start[c] || learned[c]) begin
        synced_r[c] <= 1'b1;
        ended_r[c]  <= push_here[c] && (rec_push.rtype == REC_END);
        exp_r[c]    <= o_ch_status[c].expected;
      end else if (push_here[c] && synced_r[c]) begin
        if (rec_push.rtype == REC_END) begin
          ended_r[c] <= 1'b1;
        end else begin
          exp_r[c] <= rec_next;
        end
      end
    end
  end

  // age of the gap at each channel's E, counted only while every output is ready
  logic [NUM_CH-1:0]              gap;
  logic [NUM_CH-1:0][BOUND_W-1:0] age_r;
  logic [NUM_CH-1:0][SEQ_W-1:0]   gap_exp_r;
  logic [NUM_CH-1:0]              held_off_r;
  logic [NUM_CH-1:0]              gap_open_r;
  logic [NUM_CH-1:0][BOUND_W-1:0] bound;
  logic [NUM_CH-1:0]              bound_ok;
  logic                           all_ready;

  always_comb begin
    all_ready = i_rec_ready && i_req_ready;
    for (int l = 0; l < NUM_LINE; l++) begin
      all_ready = all_ready && i_free_ready[l];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      // skew window, then R timeouts, and W for each of the R + 1 expiries
      bound[c] = BOUND_W'(i_global.skew_window) + BOUND_W'(W);
      for (int r = 0; r < MAX_RETRIES; r++) begin
        if (i_ch_cfg[c].retx_en && (r <= int'(i_global.retx_retries))) begin
          bound[c] = bound[c] + BOUND_W'(i_global.retx_timeout) + BOUND_W'(W);
        end
      end
      gap[c] = (o_ch_status[c].mode == MODE_WAIT) || (o_ch_status[c].mode == MODE_RECOVER);
      bound_ok[c] = !gap[c] || held_off_r[c] || (age_r[c] <= bound[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (!i_rst_n || !gap[c] || (o_ch_status[c].expected != gap_exp_r[c])) begin
        age_r[c]      <= '0;
        held_off_r[c] <= !all_ready;
      end else begin
        age_r[c]      <= age_r[c] + 1'b1;
        held_off_r[c] <= held_off_r[c] || !all_ready;
      end
      gap_exp_r[c] <= o_ch_status[c].expected;
      gap_open_r[c] <= i_rst_n && gap[c];
    end
  end

`ifdef FORMAL

  // settings hold still out of reset
  global_cfg_t global_r;
  ch_cfg_t     ch_cfg_r[NUM_CH];

  always_ff @(posedge i_clk) begin
    global_r <= i_global;
    ch_cfg_r <= i_ch_cfg;
  end

  bnt_fv_assume u_as_global_stable (.i_ok(!i_rst_n || !rst_prev_r || (i_global == global_r)));
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch_env
    bnt_fv_assume u_as_cfg_stable (
        .i_ok(!i_rst_n || !rst_prev_r || (i_ch_cfg[c] == ch_cfg_r[c]))
    );
  end

  for (genvar l = 0; l < NUM_LINE; l++) begin : g_line_env
    bnt_fv_assume u_as_arr (.i_ok(!i_rst_n || arr_ok[l]));
    bnt_fv_assume u_as_arr_stable (.i_ok(!i_rst_n || arr_stable[l]));
  end

  // records tile each channel's sequence space
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch_prop
    bnt_fv_assert u_f_tile (.i_ok(!i_rst_n || tile_ok[c]));
  end

`else

  // records checked, gaps that ended while every output stayed ready, and the longest of them
  int records_checked = 0;
  int gaps_timed = 0;
  int gap_longest = 0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (push_here[c] && (synced_r[c] || learned[c])) begin
          records_checked <= records_checked + 1;
        end
        if (gap_open_r[c] && !held_off_r[c] &&
            (!gap[c] || (o_ch_status[c].expected != gap_exp_r[c]))) begin
          gaps_timed <= gaps_timed + 1;
          if (int'(age_r[c]) > gap_longest) begin
            gap_longest <= int'(age_r[c]);
          end
        end
      end
    end
  end

  final begin
    $display("bnt_feed_seq_props: %0d records checked, %0d gaps timed against the bound, %s",
             records_checked, gaps_timed, $sformatf("longest %0d cycles", gap_longest));
  end

  // the environment, which the proof assumes, checked against the neighbouring units
  for (genvar l = 0; l < NUM_LINE; l++) begin : g_line_check
    a_arr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) arr_ok[l]);
  end

  // records tile each channel's sequence space, and a gap ends within the bound
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch_check
    a_tile :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push_here[c] && synced_r[c] |-> tile_ok[c]);
    a_learn :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push_here[c] && learned[c] |-> tile_ok[c]);
    a_gap_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bound_ok[c]);
  end

`endif

endmodule
