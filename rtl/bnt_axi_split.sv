module bnt_axi_split
  import bnt_pkg::*;
#(
    parameter int TAG_W  = 1,
    parameter int BEAT_W = LEN_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // burst in
    input  logic              i_burst_valid,
    output logic              o_burst_ready,
    input  logic [ADDR_W-1:0] i_burst_addr,
    input  logic [ LEN_W-1:0] i_burst_len,
    input  logic [       2:0] i_burst_size,
    input  logic [       1:0] i_burst_type,
    input  logic [ TAG_W-1:0] i_burst_tag,

    // segments out
    output logic               o_seg_valid,
    input  logic               i_seg_ready,
    output logic [LADDR_W-1:0] o_seg_laddr,
    output logic [ BEAT_W-1:0] o_seg_beats,
    output logic               o_seg_covered,
    output logic               o_seg_last,
    output logic [  TAG_W-1:0] o_seg_tag
);

  localparam int WRAP_W = 4;
  // the line address steps in two parts, so the long carry is taken from a register
  localparam int LOW_W = 12;
  localparam int HIGH_W = LADDR_W - LOW_W;
  localparam int WBYTE_W = WRAP_W + OFFS_W;
  localparam int FLAG_W = 2;
  localparam int OUT_W = LADDR_W + BEAT_W + FLAG_W + TAG_W;
  localparam logic [SIZE_W-1:0] SIZE_LINE = SIZE_W'(OFFS_W);
  localparam logic [OFFS_W-1:0] OFFS_ONES = '1;
  localparam logic [WBYTE_W-1:0] WRAP_LINE = WBYTE_W'(LINE_BYTES - 1);

  // offered burst
  logic [SIZE_W-1:0] size;
  logic [OFFS_W-1:0] size_mask;
  logic [OFFS_W-1:0] line_beats_m1;
  logic [OFFS_W-1:0] beat_idx;
  logic [OFFS_W-1:0] to_end_m1;
  logic [LEN_W-1:0] to_end_len;
  logic start_aligned;
  logic [WBYTE_W-1:0] wrap_bytes_m1;
  logic wrap_small;
  logic is_fixed;
  logic is_wrap;
  logic fixed_cov;

  // first segment
  logic [BEAT_W-1:0] first_beats;
  logic first_cov;
  logic first_last;
  logic [LEN_W-1:0] first_rem_m1;

  // current segment
  logic cur_vld_r;
  logic [LADDR_W-1:0] cur_laddr_r;
  logic [BEAT_W-1:0] cur_beats_r;
  logic cur_cov_r;
  logic cur_last_r;
  logic [TAG_W-1:0] cur_tag_r;
  logic [1:0] cur_type_r;
  logic [OFFS_W-1:0] cur_lbm1_r;
  logic [LEN_W-1:0] cur_rem_m1_r;
  logic [WRAP_W-1:0] cur_lmask_r;

  // next segment of the same burst
  logic [LEN_W-1:0] lbm1_len;
  logic step_full;
  logic step_last;
  logic [BEAT_W-1:0] step_beats;
  logic [LEN_W-1:0] step_rem_m1;
  logic [LADDR_W-1:0] laddr_inc;
  logic [WRAP_W-1:0] wrap_low;
  logic [LADDR_W-1:0] step_laddr;
  logic [HIGH_W-1:0] high_inc_r;
  logic high_inc_ok_r;
  logic low_carry;
  logic step_incr;
  logic carry_wait;

  logic advance;
  logic load;

  // output buffer, head and skid
  logic [OUT_W-1:0] cur_out;
  logic head_vld_r;
  logic [OUT_W-1:0] head_r;
  logic skid_vld_r;
  logic [OUT_W-1:0] skid_r;
  logic pop;

  // decode
  assign size = (i_burst_size > SIZE_LINE) ? SIZE_LINE : i_burst_size;
  assign size_mask = ~(OFFS_ONES << size);
  assign line_beats_m1 = OFFS_ONES >> size;
  assign beat_idx = i_burst_addr[OFFS_W-1:0] >> size;
  assign to_end_m1 = line_beats_m1 - beat_idx;
  assign to_end_len = LEN_W'(to_end_m1);
  assign start_aligned = i_burst_addr[OFFS_W-1:0] == '0;
  assign wrap_bytes_m1 = (WBYTE_W'(i_burst_len[WRAP_W-1:0]) << size) | WBYTE_W'(size_mask);
  assign wrap_small = (i_burst_len[LEN_W-1:WRAP_W] == '0) && (wrap_bytes_m1[WBYTE_W-1:OFFS_W] == '0);
  assign is_fixed = i_burst_type == BURST_FIXED;
  assign is_wrap = i_burst_type == BURST_WRAP;
  assign fixed_cov = (size == SIZE_LINE) && start_aligned;

  always_comb begin
    first_beats = BEAT_W'(i_burst_len);
    first_cov = 1'b0;
    first_last = 1'b1;
    first_rem_m1 = '0;
    if (is_fixed) begin
      first_cov = fixed_cov;
    end else if (is_wrap && wrap_small) begin
      first_cov = wrap_bytes_m1 == WRAP_LINE;
    end else if (i_burst_len > to_end_len) begin
      first_beats = BEAT_W'(to_end_m1);
      first_cov = start_aligned;
      first_last = 1'b0;
      first_rem_m1 = i_burst_len - to_end_len - 1'b1;
    end else begin
      first_cov = start_aligned && (i_burst_len == to_end_len);
    end
  end

  // step
  assign lbm1_len = LEN_W'(cur_lbm1_r);
  assign step_full = cur_rem_m1_r >= lbm1_len;
  assign step_last = cur_rem_m1_r <= lbm1_len;
  assign step_beats = step_full ? BEAT_W'(cur_lbm1_r) : BEAT_W'(cur_rem_m1_r);
  assign step_rem_m1 = cur_rem_m1_r - lbm1_len - 1'b1;
  assign low_carry = &cur_laddr_r[LOW_W-1:0];
  assign laddr_inc = {
    low_carry ? high_inc_r : cur_laddr_r[LADDR_W-1:LOW_W], cur_laddr_r[LOW_W-1:0] + 1'b1
  };
  assign wrap_low = (cur_laddr_r[WRAP_W-1:0] & ~cur_lmask_r) | (laddr_inc[WRAP_W-1:0] & cur_lmask_r);

  always_comb begin
    case (cur_type_r)
      BURST_FIXED: step_laddr = cur_laddr_r;
      BURST_WRAP:  step_laddr = {cur_laddr_r[LADDR_W-1:WRAP_W], wrap_low};
      BURST_INCR:  step_laddr = laddr_inc;
      // the reserved type steps as INCR
      default:     step_laddr = laddr_inc;
    endcase
  end

  assign step_incr = (cur_type_r != BURST_FIXED) && (cur_type_r != BURST_WRAP);

  // a carry into the upper part waits a cycle after that part was loaded or stepped,
  // since high_inc_r lags it by a cycle
  assign carry_wait = step_incr && low_carry && !high_inc_ok_r && !cur_last_r;

  // the stepper moves on registered space only, which keeps the consumer's ready off the
  // line increment
  assign advance = cur_vld_r && !skid_vld_r && !carry_wait;
  assign o_burst_ready = !cur_vld_r || (advance && cur_last_r);
  assign load = i_burst_valid && o_burst_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_vld_r <= 1'b0;
    end else if (load) begin
      cur_vld_r <= 1'b1;
    end else if (advance && cur_last_r) begin
      cur_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      cur_laddr_r <= i_burst_addr[ADDR_W-1:OFFS_W];
      cur_beats_r <= first_beats;
      cur_cov_r <= first_cov;
      cur_last_r <= first_last;
      cur_tag_r <= i_burst_tag;
      cur_type_r <= i_burst_type;
      cur_lbm1_r <= line_beats_m1;
      cur_rem_m1_r <= first_rem_m1;
      cur_lmask_r <= wrap_bytes_m1[WBYTE_W-1:OFFS_W];
    end else if (advance && !cur_last_r) begin
      cur_laddr_r <= step_laddr;
      cur_beats_r <= step_beats;
      cur_cov_r <= step_full;
      cur_last_r <= step_last;
      cur_rem_m1_r <= step_rem_m1;
    end
  end

  // upper address part plus one, a cycle behind cur_laddr_r
  always_ff @(posedge i_clk) begin
    high_inc_r <= cur_laddr_r[LADDR_W-1:LOW_W] + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_inc_ok_r <= 1'b0;
    end else begin
      high_inc_ok_r <= !(load || (advance && !cur_last_r && step_incr && low_carry));
    end
  end

  // output buffer
  assign cur_out = {cur_laddr_r, cur_beats_r, cur_cov_r, cur_last_r, cur_tag_r};
  assign pop = head_vld_r && i_seg_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_vld_r <= 1'b0;
      skid_vld_r <= 1'b0;
    end else begin
      if (pop || !head_vld_r) begin
        head_vld_r <= skid_vld_r || advance;
        skid_vld_r <= 1'b0;
      end else if (advance) begin
        skid_vld_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop || !head_vld_r) begin
      head_r <= skid_vld_r ? skid_r : cur_out;
    end else if (advance) begin
      skid_r <= cur_out;
    end
  end

  assign o_seg_valid = head_vld_r;
  assign {o_seg_laddr, o_seg_beats, o_seg_covered, o_seg_last, o_seg_tag} = head_r;

  // segment offer held until taken
  a_seg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_seg_valid && !i_seg_ready |=> o_seg_valid && $stable(
      {o_seg_laddr, o_seg_beats, o_seg_covered, o_seg_last, o_seg_tag}
  ));

  // a burst is taken only between bursts
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> !cur_vld_r || cur_last_r);

  // a segment never runs past its line
  a_beats_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_vld_r && (cur_type_r != BURST_FIXED) |-> LEN_W'(cur_beats_r) <= lbm1_len);

  // the upper part steps only from a current increment
  a_high_inc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    advance && !cur_last_r && step_incr && low_carry |->
      high_inc_r == cur_laddr_r[LADDR_W-1:LOW_W] + 1'b1);

  // the skid fills only behind a held head
  a_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_vld_r |-> head_vld_r);

  // axi4 lengths of FIXED and WRAP bursts, which their first segment's beat count relies on
  a_burst_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_burst_valid && (is_fixed || is_wrap) |-> (i_burst_len[LEN_W-1:WRAP_W] == '0) &&
      (!is_wrap || ((i_burst_len[WRAP_W-1:0] != '0) &&
      ((i_burst_len[WRAP_W-1:0] & (i_burst_len[WRAP_W-1:0] + 1'b1)) == '0))));

  // burst offer held until taken
  a_burst_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_burst_valid && !o_burst_ready |=> i_burst_valid && $stable(
      {i_burst_addr, i_burst_len, i_burst_size, i_burst_type, i_burst_tag}
  ));

endmodule
