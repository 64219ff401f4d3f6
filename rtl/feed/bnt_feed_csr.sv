module bnt_feed_csr
  import bnt_feed_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // settings
    output global_cfg_t o_global,
    output ch_cfg_t     o_ch_cfg[NUM_CH],

    // status
    input ch_status_t                  i_ch_status [  NUM_CH],
    input logic       [      CELL_W:0] i_free_cells[NUM_LINE],
    input logic       [HOLD_CNT_W-1:0] i_hold_free [NUM_LINE],

    // events
    input logic [  LINE_CNT-1:0] i_rx_cnt_ev [NUM_LINE],
    input logic [  LINE_CNT-1:0] i_seq_cnt_ev[NUM_LINE],
    input logic [GLOBAL_CNT-1:0] i_gcnt_ev,
    input logic [     SEQ_W-1:0] i_lost_count,
    input logic                  i_drained,

    output logic o_irq
);

  localparam int WORD_W = APB_DATA_W;
  localparam int CNT_IDX_W = $clog2(NUM_CNT);
  localparam int LINE_INC_W = 2;
  localparam int CNT_MSG_LOST_IDX = NUM_LINE * LINE_CNT + int'(CNT_MSG_LOST);
  localparam int CH_REG_LSB = 2;
  localparam int CH_REG_W = $clog2(CH_STRIDE) - CH_REG_LSB;
  localparam int CH_IDX_LSB = $clog2(CH_STRIDE);
  localparam int CNT_IDX_LSB = $clog2(CNT_STRIDE);
  localparam int CH_CTRL_W = 3;

  // register fields
  localparam int PARAM_CH_LSB = 0;
  localparam int PARAM_CELLS_LSB = 8;
  localparam int PARAM_CELLS_W = 16;
  localparam int MAC_HI_W = MAC_W - WORD_W;
  localparam int LINE_B_LSB = 16;
  localparam int SESSION2_LSB = 16;
  localparam int SESSION_TAIL_W = SESSION_W - 2 * WORD_W;
  localparam int ST_MODE_LSB = 0;
  localparam int ST_DRAINING = 4;
  localparam int ST_LEARNED = 5;
  localparam int ST_HELD_LSB = 16;

  // frame outcomes that raise an interrupt
  localparam logic [LINE_CNT-1:0] ERR_MASK = (LINE_CNT'(1) << CNT_ERR_TUSER) |
      (LINE_CNT'(1) << CNT_ERR_LENGTH) | (LINE_CNT'(1) << CNT_ERR_IPV4) |
      (LINE_CNT'(1) << CNT_ERR_PROTO) | (LINE_CNT'(1) << CNT_ERR_FRAG) |
      (LINE_CNT'(1) << CNT_ERR_CHANNEL) | (LINE_CNT'(1) << CNT_ERR_SESSION);
  localparam logic [LINE_CNT-1:0] OVF_MASK = (LINE_CNT'(1) << CNT_OVF_CELLS) |
      (LINE_CNT'(1) << CNT_OVF_HOLD);

  typedef enum logic [CH_REG_W-1:0] {
    CHR_CTRL        = CH_REG_W'(CHREG_CTRL >> CH_REG_LSB),
    CHR_GROUP_IP    = CH_REG_W'(CHREG_GROUP_IP >> CH_REG_LSB),
    CHR_GROUP_PORT  = CH_REG_W'(CHREG_GROUP_PORT >> CH_REG_LSB),
    CHR_SERVER_IP   = CH_REG_W'(CHREG_SERVER_IP >> CH_REG_LSB),
    CHR_SERVER_PORT = CH_REG_W'(CHREG_SERVER_PORT >> CH_REG_LSB),
    CHR_HOLD_LIMIT  = CH_REG_W'(CHREG_HOLD_LIMIT >> CH_REG_LSB),
    CHR_SESSION0    = CH_REG_W'(CHREG_SESSION0 >> CH_REG_LSB),
    CHR_SESSION1    = CH_REG_W'(CHREG_SESSION1 >> CH_REG_LSB),
    CHR_SESSION2    = CH_REG_W'(CHREG_SESSION2 >> CH_REG_LSB),
    CHR_START_LO    = CH_REG_W'(CHREG_START_LO >> CH_REG_LSB),
    CHR_START_HI    = CH_REG_W'(CHREG_START_HI >> CH_REG_LSB),
    CHR_STATUS      = CH_REG_W'(CHREG_STATUS >> CH_REG_LSB),
    CHR_E_LO        = CH_REG_W'(CHREG_E_LO >> CH_REG_LSB),
    CHR_E_HI        = CH_REG_W'(CHREG_E_HI >> CH_REG_LSB)
  } ch_reg_e;

  // decoded access
  typedef struct packed {
    logic                 hit;
    logic                 ro;
    logic                 id;
    logic                 param;
    logic                 ctrl;
    logic                 irq_status;
    logic                 irq_enable;
    logic                 own_mac_lo;
    logic                 own_mac_hi;
    logic                 own_ip;
    logic                 own_port;
    logic                 gw_mac_lo;
    logic                 gw_mac_hi;
    logic                 skew_window;
    logic                 retx_timeout;
    logic                 retx_limits;
    logic                 free_cells;
    logic                 hold_free;
    logic                 cnt;
    logic [CNT_IDX_W-1:0] cnt_idx;
    logic                 cnt_hi;
    logic                 ch;
    logic [CH_W-1:0]      ch_idx;
    ch_reg_e              ch_reg;
  } dec_t;

  // decode kept for the access phase of a write
  typedef struct packed {
    logic            ok;
    logic            ctrl;
    logic            irq_status;
    logic            irq_enable;
    logic            own_mac_lo;
    logic            own_mac_hi;
    logic            own_ip;
    logic            own_port;
    logic            gw_mac_lo;
    logic            gw_mac_hi;
    logic            skew_window;
    logic            retx_timeout;
    logic            retx_limits;
    logic            ch;
    logic [CH_W-1:0] ch_idx;
    ch_reg_e         ch_reg;
  } wr_dec_t;

  dec_t                        dec;
  wr_dec_t                     wr_dec;
  wr_dec_t                     wr_dec_r;
  logic       [APB_ADDR_W-1:0] word_addr;
  logic                        setup;
  logic                        access;
  logic                        wr;
  logic       [    WORD_W-1:0] rdata;
  logic       [    WORD_W-1:0] ch_rdata;
  logic       [    WORD_W-1:0] cnt_lo_sel;
  logic       [    WORD_W-1:0] cnt_hi_sel;
  ch_status_t                  status_sel;

  logic                        pready_r;
  logic       [    WORD_W-1:0] prdata_r;
  logic                        pslverr_r;
  logic                        hold_load_r;
  logic       [ CNT_IDX_W-1:0] hold_idx_r;
  logic       [    WORD_W-1:0] cnt_hold_r;
  logic                        cnt_clr;

  // global settings
  logic       [   NUM_IRQ-1:0] irq_status_r;
  logic       [   NUM_IRQ-1:0] irq_enable_r;
  logic       [   NUM_IRQ-1:0] irq_ev_r;
  logic                        irq_r;
  logic       [    WORD_W-1:0] own_mac_lo_r;
  logic       [  MAC_HI_W-1:0] own_mac_hi_r;
  logic       [      IP_W-1:0] own_ip_r;
  logic       [    PORT_W-1:0] own_port_r;
  logic       [    WORD_W-1:0] gw_mac_lo_r;
  logic       [  MAC_HI_W-1:0] gw_mac_hi_r;
  logic       [    SKEW_W-1:0] skew_window_r;
  logic       [ TIMEOUT_W-1:0] retx_timeout_r;
  logic       [   RETRY_W-1:0] retx_retries_r;
  logic       [ MSG_CNT_W-1:0] retx_max_count_r;

  // channel table
  logic       [ CH_CTRL_W-1:0] ch_ctrl_r        [ NUM_CH];
  logic       [      IP_W-1:0] group_ip_r       [ NUM_CH];
  logic       [    PORT_W-1:0] group_port_r     [ NUM_CH];
  logic       [      IP_W-1:0] server_ip_r      [ NUM_CH];
  logic       [    PORT_W-1:0] server_port_r    [ NUM_CH];
  logic       [    HELD_W-1:0] hold_limit_r     [ NUM_CH];
  logic       [ SESSION_W-1:0] session_r        [ NUM_CH];
  logic       [     SEQ_W-1:0] start_r          [ NUM_CH];

  // counters
  logic       [LINE_INC_W-1:0] inc_r            [NUM_CNT];
  logic       [     SEQ_W-1:0] lost_r;
  logic       [    WORD_W-1:0] lost_hi_r;
  logic       [    WORD_W-1:0] cnt_lo_r         [NUM_CNT];
  logic       [    WORD_W-1:0] cnt_hi_r         [NUM_CNT];
  logic       [   NUM_CNT-1:0] cnt_carry_r;

  // apb phases
  assign setup = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign wr = access && i_pwrite && wr_dec_r.ok;

  // address decode, paddr[1:0] ignored
  assign word_addr = {i_paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    dec = '0;
    dec.cnt_idx = CNT_IDX_W'((word_addr - REG_CNT_BASE) >> CNT_IDX_LSB);
    dec.cnt_hi = word_addr[2];
    dec.ch_idx = word_addr[CH_IDX_LSB+:CH_W];
    dec.ch_reg = ch_reg_e'(word_addr[CH_REG_LSB+:CH_REG_W]);
    unique case (word_addr)
      REG_ID:           dec.id = 1'b1;
      REG_PARAM:        dec.param = 1'b1;
      REG_CTRL:         dec.ctrl = 1'b1;
      REG_IRQ_STATUS:   dec.irq_status = 1'b1;
      REG_IRQ_ENABLE:   dec.irq_enable = 1'b1;
      REG_OWN_MAC_LO:   dec.own_mac_lo = 1'b1;
      REG_OWN_MAC_HI:   dec.own_mac_hi = 1'b1;
      REG_OWN_IP:       dec.own_ip = 1'b1;
      REG_OWN_PORT:     dec.own_port = 1'b1;
      REG_GW_MAC_LO:    dec.gw_mac_lo = 1'b1;
      REG_GW_MAC_HI:    dec.gw_mac_hi = 1'b1;
      REG_SKEW_WINDOW:  dec.skew_window = 1'b1;
      REG_RETX_TIMEOUT: dec.retx_timeout = 1'b1;
      REG_RETX_LIMITS:  dec.retx_limits = 1'b1;
      REG_FREE_CELLS:   dec.free_cells = 1'b1;
      REG_HOLD_FREE:    dec.hold_free = 1'b1;
      default: begin
        if (word_addr >= REG_CNT_BASE &&
            word_addr < REG_CNT_BASE + APB_ADDR_W'(NUM_CNT * CNT_STRIDE)) begin
          dec.cnt = 1'b1;
        end
        if (word_addr >= REG_CH_BASE) begin
          unique case (dec.ch_reg)
            CHR_CTRL, CHR_GROUP_IP, CHR_GROUP_PORT, CHR_SERVER_IP, CHR_SERVER_PORT,
                CHR_HOLD_LIMIT, CHR_SESSION0, CHR_SESSION1, CHR_SESSION2, CHR_START_LO,
                CHR_START_HI, CHR_STATUS, CHR_E_LO, CHR_E_HI:
            dec.ch = 1'b1;
            default: dec.ch = 1'b0;
          endcase
        end
      end
    endcase
    dec.hit = dec.id || dec.param || dec.ctrl || dec.irq_status || dec.irq_enable ||
              dec.own_mac_lo || dec.own_mac_hi || dec.own_ip || dec.own_port || dec.gw_mac_lo ||
              dec.gw_mac_hi || dec.skew_window || dec.retx_timeout || dec.retx_limits ||
              dec.free_cells || dec.hold_free || dec.cnt || dec.ch;
    dec.ro = dec.id || dec.param || dec.free_cells || dec.hold_free || dec.cnt ||
             (dec.ch && (dec.ch_reg == CHR_STATUS || dec.ch_reg == CHR_E_LO ||
                         dec.ch_reg == CHR_E_HI));
  end

  always_comb begin
    wr_dec.ok = dec.hit && !dec.ro;
    wr_dec.ctrl = dec.ctrl;
    wr_dec.irq_status = dec.irq_status;
    wr_dec.irq_enable = dec.irq_enable;
    wr_dec.own_mac_lo = dec.own_mac_lo;
    wr_dec.own_mac_hi = dec.own_mac_hi;
    wr_dec.own_ip = dec.own_ip;
    wr_dec.own_port = dec.own_port;
    wr_dec.gw_mac_lo = dec.gw_mac_lo;
    wr_dec.gw_mac_hi = dec.gw_mac_hi;
    wr_dec.skew_window = dec.skew_window;
    wr_dec.retx_timeout = dec.retx_timeout;
    wr_dec.retx_limits = dec.retx_limits;
    wr_dec.ch = dec.ch;
    wr_dec.ch_idx = dec.ch_idx;
    wr_dec.ch_reg = dec.ch_reg;
  end

  // counter selects, only over counters that exist
  always_comb begin
    cnt_lo_sel = '0;
    cnt_hi_sel = '0;
    for (int k = 0; k < NUM_CNT; k++) begin
      if (dec.cnt_idx == CNT_IDX_W'(k)) begin
        cnt_lo_sel = cnt_lo_r[k];
      end
      if (hold_idx_r == CNT_IDX_W'(k)) begin
        cnt_hi_sel = cnt_hi_r[k];
      end
    end
  end

  // channel read mux
  assign status_sel = i_ch_status[dec.ch_idx];

  always_comb begin
    ch_rdata = '0;
    unique case (dec.ch_reg)
      CHR_CTRL: ch_rdata[CH_CTRL_W-1:0] = ch_ctrl_r[dec.ch_idx];
      CHR_GROUP_IP: ch_rdata = group_ip_r[dec.ch_idx];
      CHR_GROUP_PORT: ch_rdata[PORT_W-1:0] = group_port_r[dec.ch_idx];
      CHR_SERVER_IP: ch_rdata = server_ip_r[dec.ch_idx];
      CHR_SERVER_PORT: ch_rdata[PORT_W-1:0] = server_port_r[dec.ch_idx];
      CHR_HOLD_LIMIT: ch_rdata[HELD_W-1:0] = hold_limit_r[dec.ch_idx];
      CHR_SESSION0: ch_rdata = session_r[dec.ch_idx][SESSION_W-1-:WORD_W];
      CHR_SESSION1: ch_rdata = session_r[dec.ch_idx][SESSION_W-1-WORD_W-:WORD_W];
      CHR_SESSION2:
      ch_rdata[SESSION2_LSB+:SESSION_TAIL_W] = session_r[dec.ch_idx][SESSION_TAIL_W-1:0];
      CHR_START_LO: ch_rdata = start_r[dec.ch_idx][WORD_W-1:0];
      CHR_START_HI: ch_rdata = start_r[dec.ch_idx][SEQ_W-1:WORD_W];
      CHR_STATUS: begin
        ch_rdata[ST_MODE_LSB+:$bits(mode_e)] = status_sel.mode;
        ch_rdata[ST_DRAINING] = status_sel.draining;
        ch_rdata[ST_LEARNED] = status_sel.learned;
        ch_rdata[ST_HELD_LSB+:HELD_W] = status_sel.held;
      end
      CHR_E_LO: ch_rdata = status_sel.expected[WORD_W-1:0];
      CHR_E_HI: ch_rdata = status_sel.expected[SEQ_W-1:WORD_W];
      default: ch_rdata = '0;
    endcase
  end

  // read mux
  always_comb begin
    rdata = '0;
    if (dec.id) begin
      rdata = FEED_ID;
    end
    if (dec.param) begin
      rdata[PARAM_CH_LSB+:8] = 8'(NUM_CH);
      rdata[PARAM_CELLS_LSB+:PARAM_CELLS_W] = PARAM_CELLS_W'(BANK_CELLS);
    end
    if (dec.irq_status) begin
      rdata[NUM_IRQ-1:0] = irq_status_r;
    end
    if (dec.irq_enable) begin
      rdata[NUM_IRQ-1:0] = irq_enable_r;
    end
    if (dec.own_mac_lo) begin
      rdata = own_mac_lo_r;
    end
    if (dec.own_mac_hi) begin
      rdata[MAC_HI_W-1:0] = own_mac_hi_r;
    end
    if (dec.own_ip) begin
      rdata = own_ip_r;
    end
    if (dec.own_port) begin
      rdata[PORT_W-1:0] = own_port_r;
    end
    if (dec.gw_mac_lo) begin
      rdata = gw_mac_lo_r;
    end
    if (dec.gw_mac_hi) begin
      rdata[MAC_HI_W-1:0] = gw_mac_hi_r;
    end
    if (dec.skew_window) begin
      rdata[SKEW_W-1:0] = skew_window_r;
    end
    if (dec.retx_timeout) begin
      rdata[TIMEOUT_W-1:0] = retx_timeout_r;
    end
    if (dec.retx_limits) begin
      rdata[RETX_RETRIES_LSB+:RETRY_W] = retx_retries_r;
      rdata[RETX_MAX_COUNT_LSB+:MSG_CNT_W] = retx_max_count_r;
    end
    if (dec.free_cells) begin
      rdata[0+:CELL_W+1] = i_free_cells[LINE_A];
      rdata[LINE_B_LSB+:CELL_W+1] = i_free_cells[LINE_B];
    end
    if (dec.hold_free) begin
      rdata[0+:HOLD_CNT_W] = i_hold_free[LINE_A];
      rdata[LINE_B_LSB+:HOLD_CNT_W] = i_hold_free[LINE_B];
    end
    if (dec.cnt) begin
      rdata = dec.cnt_hi ? cnt_hold_r : cnt_lo_sel;
    end
    if (dec.ch) begin
      rdata = ch_rdata;
    end
  end

  // read data and the decode are taken in the setup phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
      pslverr_r <= 1'b0;
      hold_load_r <= 1'b0;
      hold_idx_r <= '0;
      wr_dec_r <= '0;
    end else begin
      hold_load_r <= 1'b0;
      if (setup) begin
        prdata_r <= i_pwrite ? '0 : rdata;
        pslverr_r <= !dec.hit || (i_pwrite && dec.ro);
        hold_load_r <= !i_pwrite && dec.cnt && !dec.cnt_hi;
        hold_idx_r <= dec.cnt_idx;
        wr_dec_r <= wr_dec;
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

  // global settings
  assign cnt_clr   = wr && wr_dec_r.ctrl && i_pwdata[CTRL_CNT_CLR];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r <= '0;
      own_mac_lo_r <= '0;
      own_mac_hi_r <= '0;
      own_ip_r <= '0;
      own_port_r <= '0;
      gw_mac_lo_r <= '0;
      gw_mac_hi_r <= '0;
      skew_window_r <= '0;
      retx_timeout_r <= '0;
      retx_retries_r <= '0;
      retx_max_count_r <= '0;
    end else if (wr) begin
      if (wr_dec_r.irq_enable) begin
        irq_enable_r <= i_pwdata[NUM_IRQ-1:0];
      end
      if (wr_dec_r.own_mac_lo) begin
        own_mac_lo_r <= i_pwdata;
      end
      if (wr_dec_r.own_mac_hi) begin
        own_mac_hi_r <= i_pwdata[MAC_HI_W-1:0];
      end
      if (wr_dec_r.own_ip) begin
        own_ip_r <= i_pwdata;
      end
      if (wr_dec_r.own_port) begin
        own_port_r <= i_pwdata[PORT_W-1:0];
      end
      if (wr_dec_r.gw_mac_lo) begin
        gw_mac_lo_r <= i_pwdata;
      end
      if (wr_dec_r.gw_mac_hi) begin
        gw_mac_hi_r <= i_pwdata[MAC_HI_W-1:0];
      end
      if (wr_dec_r.skew_window) begin
        skew_window_r <= i_pwdata[SKEW_W-1:0];
      end
      if (wr_dec_r.retx_timeout) begin
        retx_timeout_r <= i_pwdata[TIMEOUT_W-1:0];
      end
      if (wr_dec_r.retx_limits) begin
        retx_retries_r   <= i_pwdata[RETX_RETRIES_LSB+:RETRY_W];
        retx_max_count_r <= i_pwdata[RETX_MAX_COUNT_LSB+:MSG_CNT_W];
      end
    end
  end

  // a maximum count of 0 is taken as 1
  always_comb begin
    o_global.own_mac = {own_mac_hi_r, own_mac_lo_r};
    o_global.own_ip = own_ip_r;
    o_global.own_port = own_port_r;
    o_global.gw_mac = {gw_mac_hi_r, gw_mac_lo_r};
    o_global.skew_window = skew_window_r;
    o_global.retx_timeout = retx_timeout_r;
    o_global.retx_retries = retx_retries_r;
    o_global.retx_max_count = (retx_max_count_r == '0) ? MSG_CNT_W'(1) : retx_max_count_r;
  end

  // channel table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        ch_ctrl_r[c] <= '0;
        group_ip_r[c] <= '0;
        group_port_r[c] <= '0;
        server_ip_r[c] <= '0;
        server_port_r[c] <= '0;
        hold_limit_r[c] <= '0;
        session_r[c] <= '0;
        start_r[c] <= '0;
      end
    end else if (wr && wr_dec_r.ch) begin
      unique case (wr_dec_r.ch_reg)
        CHR_CTRL: ch_ctrl_r[wr_dec_r.ch_idx] <= i_pwdata[CH_CTRL_W-1:0];
        CHR_GROUP_IP: group_ip_r[wr_dec_r.ch_idx] <= i_pwdata;
        CHR_GROUP_PORT: group_port_r[wr_dec_r.ch_idx] <= i_pwdata[PORT_W-1:0];
        CHR_SERVER_IP: server_ip_r[wr_dec_r.ch_idx] <= i_pwdata;
        CHR_SERVER_PORT: server_port_r[wr_dec_r.ch_idx] <= i_pwdata[PORT_W-1:0];
        CHR_HOLD_LIMIT: hold_limit_r[wr_dec_r.ch_idx] <= i_pwdata[HELD_W-1:0];
        CHR_SESSION0: session_r[wr_dec_r.ch_idx][SESSION_W-1-:WORD_W] <= i_pwdata;
        CHR_SESSION1: session_r[wr_dec_r.ch_idx][SESSION_W-1-WORD_W-:WORD_W] <= i_pwdata;
        CHR_SESSION2:
        session_r[wr_dec_r.ch_idx][SESSION_TAIL_W-1:0] <= i_pwdata[SESSION2_LSB+:SESSION_TAIL_W];
        CHR_START_LO: start_r[wr_dec_r.ch_idx][WORD_W-1:0] <= i_pwdata;
        CHR_START_HI: start_r[wr_dec_r.ch_idx][SEQ_W-1:WORD_W] <= i_pwdata;
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      o_ch_cfg[c].enable = ch_ctrl_r[c][CH_CTRL_ENABLE];
      o_ch_cfg[c].learn = ch_ctrl_r[c][CH_CTRL_LEARN];
      o_ch_cfg[c].retx_en = ch_ctrl_r[c][CH_CTRL_RETX];
      o_ch_cfg[c].group_ip = group_ip_r[c];
      o_ch_cfg[c].group_port = group_port_r[c];
      o_ch_cfg[c].server_ip = server_ip_r[c];
      o_ch_cfg[c].server_port = server_port_r[c];
      o_ch_cfg[c].hold_limit = hold_limit_r[c];
      o_ch_cfg[c].session = session_r[c];
      o_ch_cfg[c].start = start_r[c];
    end
  end

  // interrupt causes, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_ev_r <= '0;
    end else begin
      irq_ev_r <= '0;
      irq_ev_r[IRQ_GAP] <= i_gcnt_ev[CNT_REC_GAP];
      irq_ev_r[IRQ_END] <= i_gcnt_ev[CNT_REC_END];
      for (int l = 0; l < NUM_LINE; l++) begin
        if (|((i_rx_cnt_ev[l] | i_seq_cnt_ev[l]) & OVF_MASK)) begin
          irq_ev_r[IRQ_OVERFLOW] <= 1'b1;
        end
        if (|((i_rx_cnt_ev[l] | i_seq_cnt_ev[l]) & ERR_MASK)) begin
          irq_ev_r[IRQ_ERROR] <= 1'b1;
        end
      end
      irq_ev_r[IRQ_DRAINED] <= i_drained;
    end
  end

  // status, set wins over clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~((wr && wr_dec_r.irq_status) ?
                                        i_pwdata[NUM_IRQ-1:0] : '0)) | irq_ev_r;
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // counters
  // The events are registered first, and the high word takes the carry one cycle later to
  // keep each add at 32 bits. MSG_LOST adds the high word of its lost count in that same
  // later cycle. The registered events are dropped by a clear, so an event in the cycle of the
  // clear is not counted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cnt_clr) begin
      for (int k = 0; k < NUM_CNT; k++) begin
        inc_r[k] <= '0;
        cnt_lo_r[k] <= '0;
        cnt_hi_r[k] <= '0;
      end
      lost_r <= '0;
      lost_hi_r <= '0;
      cnt_carry_r <= '0;
    end else begin
      for (int l = 0; l < NUM_LINE; l++) begin
        for (int i = 0; i < LINE_CNT; i++) begin
          inc_r[l*LINE_CNT+i] <= LINE_INC_W'(i_rx_cnt_ev[l][i]) + LINE_INC_W'(i_seq_cnt_ev[l][i]);
        end
      end
      for (int i = 0; i < GLOBAL_CNT; i++) begin
        inc_r[NUM_LINE*LINE_CNT+i] <= LINE_INC_W'(i_gcnt_ev[i]);
      end
      lost_r <= i_gcnt_ev[CNT_MSG_LOST] ? i_lost_count : '0;
      lost_hi_r <= lost_r[SEQ_W-1:WORD_W];
      for (int k = 0; k < NUM_CNT; k++) begin
        if (k == CNT_MSG_LOST_IDX) begin
          {cnt_carry_r[k], cnt_lo_r[k]} <= (WORD_W + 1)'(cnt_lo_r[k]) +
              (WORD_W + 1)'(lost_r[WORD_W-1:0]);
          cnt_hi_r[k] <= cnt_hi_r[k] + lost_hi_r + WORD_W'(cnt_carry_r[k]);
        end else begin
          {cnt_carry_r[k], cnt_lo_r[k]} <= (WORD_W + 1)'(cnt_lo_r[k]) + (WORD_W + 1)'(inc_r[k]);
          cnt_hi_r[k] <= cnt_hi_r[k] + WORD_W'(cnt_carry_r[k]);
        end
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
    i_rst_n && cnt_clr |=> lost_r == '0 && cnt_carry_r == '0 && cnt_hold_r == '0);
  for (genvar k = 0; k < NUM_CNT; k++) begin : g_cnt_check
    if (k != CNT_MSG_LOST_IDX) begin : g_unit
      a_carry_after_wrap :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cnt_carry_r[k] |-> cnt_lo_r[k] < WORD_W'(1 << LINE_INC_W));
    end
  end
  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq |-> $past(
      |(irq_status_r & irq_enable_r)
  ));

endmodule
