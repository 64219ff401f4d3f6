module bnt_csr
  import bnt_pkg::*;
#(
    parameter int NTRK   = NUM_TRK,
    parameter int NCHAIN = NUM_CHAIN
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    // control
    output logic o_stash_en,
    output win_t o_win     [NUM_WIN],

    // events
    input logic [ NUM_CNT-1:0] i_cnt_ev,
    input logic [ NUM_IRQ-1:0] i_irq_ev,
    input logic [NUM_PERR-1:0] i_perr,
    input logic [HP_TAG_W-1:0] i_perr_tag,

    output logic o_irq
);

  localparam int WIN_W = $clog2(NUM_WIN);
  localparam int CNT_W = $clog2(NUM_CNT);
  localparam int LO_LSB = OFFS_W;

  // register fields
  localparam int CTRL_STASH_EN = 0;
  localparam int CTRL_CNT_CLR = 1;
  localparam int PERR_TAG_LSB = 8;
  localparam int WIN_CTRL_EN = 0;
  localparam int WIN_CTRL_CORE_LSB = 8;
  localparam int WIN_CTRL_CORE_LANE = WIN_CTRL_CORE_LSB / 8;
  localparam int APB_LANES = 4;

  typedef enum logic [2:0] {
    WREG_BASE_LO  = 3'd0,
    WREG_BASE_HI  = 3'd1,
    WREG_LIMIT_LO = 3'd2,
    WREG_LIMIT_HI = 3'd3,
    WREG_CTRL     = 3'd4
  } wreg_e;

  // decoded access
  typedef struct packed {
    logic             hit;
    logic             ro;
    logic             id;
    logic             param0;
    logic             param1;
    logic             ctrl;
    logic             irq_status;
    logic             irq_enable;
    logic             perr_status;
    logic             win;
    logic [WIN_W-1:0] win_idx;
    wreg_e            win_reg;
    logic             cnt;
    logic [CNT_W-1:0] cnt_idx;
    logic             cnt_hi;
  } dec_t;

  dec_t                dec;
  logic [        11:0] word_addr;
  logic                pready_r;
  logic [        31:0] cnt_lo_sel;
  logic [        31:0] cnt_hi_sel;
  logic                setup;
  logic                access;
  logic                wr;
  logic [        31:0] rdata;
  logic [        31:0] wdata;

  logic [        31:0] prdata_r;
  logic                pslverr_r;
  logic                stash_en_r;
  logic [ NUM_IRQ-1:0] irq_status_r;
  logic [ NUM_IRQ-1:0] irq_enable_r;
  logic [NUM_PERR-1:0] perr_status_r;
  logic [HP_TAG_W-1:0] perr_tag_r;
  logic                irq_r;
  logic [   31:LO_LSB] base_lo_r     [NUM_WIN];
  logic [        31:0] base_hi_r     [NUM_WIN];
  logic [   31:LO_LSB] limit_lo_r    [NUM_WIN];
  logic [        31:0] limit_hi_r    [NUM_WIN];
  logic                win_en_r      [NUM_WIN];
  logic [  CORE_W-1:0] win_core_r    [NUM_WIN];
  logic [        31:0] cnt_lo_r      [NUM_CNT];
  logic [        31:0] cnt_hi_r      [NUM_CNT];
  logic [ NUM_CNT-1:0] cnt_ev_r;
  logic [ NUM_CNT-1:0] cnt_carry_r;
  logic [        31:0] cnt_hold_r;
  logic                hold_load_r;
  logic [   CNT_W-1:0] hold_idx_r;
  logic                cnt_clr;

  // apb phases
  assign setup = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign wr = access && i_pwrite && dec.hit && !dec.ro;

  // address decode, paddr[1:0] ignored
  assign word_addr = {i_paddr[11:2], 2'b00};

  always_comb begin
    dec = '0;
    dec.win_idx = word_addr[5+:WIN_W];
    dec.win_reg = wreg_e'(word_addr[4:2]);
    dec.cnt_idx = word_addr[3+:CNT_W];
    dec.cnt_hi = word_addr[2];
    unique case (word_addr)
      REG_ID:          dec.id = 1'b1;
      REG_PARAM0:      dec.param0 = 1'b1;
      REG_PARAM1:      dec.param1 = 1'b1;
      REG_CTRL:        dec.ctrl = 1'b1;
      REG_IRQ_STATUS:  dec.irq_status = 1'b1;
      REG_IRQ_ENABLE:  dec.irq_enable = 1'b1;
      REG_PERR_STATUS: dec.perr_status = 1'b1;
      default: begin
        if (word_addr >= REG_WIN_BASE && word_addr < REG_WIN_BASE + 12'(NUM_WIN * WIN_STRIDE)) begin
          dec.win = word_addr[4:2] <= 3'(WREG_CTRL);
        end
        if (word_addr >= REG_CNT_BASE && word_addr < REG_CNT_BASE + 12'(NUM_CNT * CNT_STRIDE)) begin
          dec.cnt = 1'b1;
        end
      end
    endcase
    dec.hit = dec.id || dec.param0 || dec.param1 || dec.ctrl || dec.irq_status ||
              dec.irq_enable || dec.perr_status || dec.win || dec.cnt;
    dec.ro = dec.id || dec.param0 || dec.param1 || dec.cnt;
  end

  // counter selects, only over counters that exist
  always_comb begin
    cnt_lo_sel = '0;
    cnt_hi_sel = '0;
    for (int k = 0; k < NUM_CNT; k++) begin
      if (dec.cnt_idx == CNT_W'(k)) begin
        cnt_lo_sel = cnt_lo_r[k];
      end
      if (hold_idx_r == CNT_W'(k)) begin
        cnt_hi_sel = cnt_hi_r[k];
      end
    end
  end

  // read mux
  always_comb begin
    rdata = '0;
    if (dec.id) begin
      rdata = ID_VALUE;
    end
    if (dec.param0) begin
      rdata = {8'(NUM_RD), 8'(NCHAIN), 16'(NTRK)};
    end
    if (dec.param1) begin
      rdata = {8'(NUM_WIN), 8'(LINE_BYTES), 16'(NUM_SLOT)};
    end
    if (dec.ctrl) begin
      rdata[CTRL_STASH_EN] = stash_en_r;
    end
    if (dec.irq_status) begin
      rdata[NUM_IRQ-1:0] = irq_status_r;
    end
    if (dec.irq_enable) begin
      rdata[NUM_IRQ-1:0] = irq_enable_r;
    end
    if (dec.perr_status) begin
      rdata[NUM_PERR-1:0] = perr_status_r;
      rdata[PERR_TAG_LSB+:HP_TAG_W] = perr_tag_r;
    end
    if (dec.win) begin
      unique case (dec.win_reg)
        WREG_BASE_LO:  rdata[31:LO_LSB] = base_lo_r[dec.win_idx];
        WREG_BASE_HI:  rdata = base_hi_r[dec.win_idx];
        WREG_LIMIT_LO: rdata[31:LO_LSB] = limit_lo_r[dec.win_idx];
        WREG_LIMIT_HI: rdata = limit_hi_r[dec.win_idx];
        default: begin
          rdata[WIN_CTRL_EN] = win_en_r[dec.win_idx];
          rdata[WIN_CTRL_CORE_LSB+:CORE_W] = win_core_r[dec.win_idx];
        end
      endcase
    end
    if (dec.cnt) begin
      rdata = dec.cnt_hi ? cnt_hold_r : cnt_lo_sel;
    end
  end

  // read data is taken in the setup phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
      pslverr_r <= 1'b0;
      hold_load_r <= 1'b0;
      hold_idx_r <= '0;
    end else begin
      hold_load_r <= 1'b0;
      if (setup) begin
        prdata_r <= i_pwrite ? '0 : rdata;
        pslverr_r <= !dec.hit;
        hold_load_r <= !i_pwrite && dec.cnt && !dec.cnt_hi;
        hold_idx_r <= dec.cnt_idx;
      end
    end
  end

  // ready from the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
    end else begin
      pready_r <= 1'b1;
    end
  end

  assign o_pready  = pready_r;
  assign o_prdata  = prdata_r;
  assign o_pslverr = pslverr_r;

  // control
  assign cnt_clr   = wr && dec.ctrl && i_pstrb[0] && i_pwdata[CTRL_CNT_CLR];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_en_r   <= 1'b1;
      irq_enable_r <= '0;
    end else begin
      if (wr && dec.ctrl && i_pstrb[0]) begin
        stash_en_r <= i_pwdata[CTRL_STASH_EN];
      end
      if (wr && dec.irq_enable && i_pstrb[0]) begin
        irq_enable_r <= i_pwdata[NUM_IRQ-1:0];
      end
    end
  end

  // status, set wins over clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      perr_status_r <= '0;
      perr_tag_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~((wr && dec.irq_status && i_pstrb[0]) ?
                                        i_pwdata[NUM_IRQ-1:0] : '0)) | i_irq_ev;
      perr_status_r <= (perr_status_r & ~((wr && dec.perr_status && i_pstrb[0]) ?
                                          i_pwdata[NUM_PERR-1:0] : '0)) | i_perr;
      if (|i_perr) begin
        perr_tag_r <= i_perr_tag;
      end
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // stash windows, written by byte lane over the value read
  always_comb begin
    for (int b = 0; b < APB_LANES; b++) begin
      wdata[b*8+:8] = i_pstrb[b] ? i_pwdata[b*8+:8] : rdata[b*8+:8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < NUM_WIN; w++) begin
        base_lo_r[w]  <= '0;
        base_hi_r[w]  <= '0;
        limit_lo_r[w] <= '0;
        limit_hi_r[w] <= '0;
        win_en_r[w]   <= 1'b0;
        win_core_r[w] <= '0;
      end
    end else if (wr && dec.win) begin
      unique case (dec.win_reg)
        WREG_BASE_LO:  base_lo_r[dec.win_idx] <= wdata[31:LO_LSB];
        WREG_BASE_HI:  base_hi_r[dec.win_idx] <= wdata;
        WREG_LIMIT_LO: limit_lo_r[dec.win_idx] <= wdata[31:LO_LSB];
        WREG_LIMIT_HI: limit_hi_r[dec.win_idx] <= wdata;
        default: begin
          if (i_pstrb[0]) begin
            win_en_r[dec.win_idx] <= i_pwdata[WIN_CTRL_EN];
          end
          if (i_pstrb[WIN_CTRL_CORE_LANE]) begin
            win_core_r[dec.win_idx] <= i_pwdata[WIN_CTRL_CORE_LSB+:CORE_W];
          end
        end
      endcase
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WIN; w++) begin
      o_win[w].en = win_en_r[w];
      o_win[w].core = win_core_r[w];
      o_win[w].base = {base_hi_r[w], base_lo_r[w]};
      o_win[w].limit = {limit_hi_r[w], limit_lo_r[w]};
    end
  end

  assign o_stash_en = stash_en_r;

  // counters
  // The events are registered first, because some arrive late from the input ports, and the
  // high word takes the carry one cycle later to keep each add at 32 bits. The registered
  // events are dropped by a clear, so an event in the cycle of the clear is not counted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cnt_clr) begin
      for (int k = 0; k < NUM_CNT; k++) begin
        cnt_lo_r[k] <= '0;
        cnt_hi_r[k] <= '0;
      end
      cnt_ev_r <= '0;
      cnt_carry_r <= '0;
    end else begin
      cnt_ev_r <= i_cnt_ev;
      for (int k = 0; k < NUM_CNT; k++) begin
        cnt_lo_r[k] <= cnt_lo_r[k] + 32'(cnt_ev_r[k]);
        cnt_hi_r[k] <= cnt_hi_r[k] + 32'(cnt_carry_r[k]);
        cnt_carry_r[k] <= cnt_ev_r[k] && (&cnt_lo_r[k]);
      end
    end
  end

  // the high word is held in the access phase, after a pending carry has landed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cnt_clr) begin
      cnt_hold_r <= '0;
    end else if (hold_load_r) begin
      cnt_hold_r <= cnt_hi_sel;
    end
  end

  // assertions
  a_apb_access_follows_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> i_psel && i_penable);
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ));
  a_pready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && o_pready |=> o_pready);
  a_clear_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && cnt_clr |=> cnt_ev_r == '0 && cnt_carry_r == '0 && cnt_hold_r == '0);
  for (genvar k = 0; k < NUM_CNT; k++) begin : g_cnt_check
    a_carry_after_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_carry_r[k] |-> cnt_lo_r[k] == '0);
  end
  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq |-> $past(
      |(irq_status_r & irq_enable_r)
  ));

endmodule
