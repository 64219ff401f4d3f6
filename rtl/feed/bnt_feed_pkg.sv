package bnt_feed_pkg;

  // streams
  localparam int DATA_W = 512;
  localparam int KEEP_W = DATA_W / 8;
  localparam int BEAT_BYTES = KEEP_W;
  localparam int BEAT_OFFS_W = $clog2(BEAT_BYTES);

  // feed
  localparam int NUM_CH = 32;
  localparam int CH_W = $clog2(NUM_CH);
  localparam int NUM_LINE = 2;
  localparam int SEQ_W = 64;
  localparam int MSG_CNT_W = 16;
  localparam int SESSION_W = 80;
  localparam int MAC_W = 48;
  localparam int IP_W = 32;
  localparam int PORT_W = 16;

  localparam logic [MSG_CNT_W-1:0] COUNT_HEARTBEAT = '0;
  localparam logic [MSG_CNT_W-1:0] COUNT_END = '1;

  // frame limits
  localparam int ETH_HDR_BYTES = 14;
  localparam int VLAN_BYTES = 4;
  localparam int IPV4_MIN_HDR_BYTES = 20;
  localparam int UDP_HDR_BYTES = 8;
  localparam int MOLD_HDR_BYTES = 20;
  localparam int IPV4_MAX_TOTAL = 1500;
  localparam int IP_LEN_W = 16;
  localparam int MAX_PAYLOAD = IPV4_MAX_TOTAL - IPV4_MIN_HDR_BYTES - UDP_HDR_BYTES - MOLD_HDR_BYTES;
  localparam int PAY_W = $clog2(MAX_PAYLOAD + 1);

  // packet buffer, one bank a line
  localparam int CELL_BYTES = 64;
  localparam int NUM_SUB = 2;
  localparam int SUB_CELLS = 256;
  localparam int SUB_IDX_W = $clog2(SUB_CELLS);
  localparam int BANK_CELLS = NUM_SUB * SUB_CELLS;
  localparam int CELL_W = SUB_IDX_W + 1;
  localparam int SUB_CNT_W = $clog2(SUB_CELLS + 1);
  localparam int MAX_CELLS = (MAX_PAYLOAD + CELL_BYTES - 1) / CELL_BYTES;
  localparam int NCELL_W = $clog2(MAX_CELLS + 1);
  localparam int SUB_RSV_W = $clog2(MAX_CELLS / 2 + 2);

  // sequencer
  localparam int ARR_DEPTH = 8;
  localparam int REC_DEPTH = 8;
  localparam int FREE_DEPTH = 4;
  localparam int HOLD_DEPTH = 128;
  localparam int HOLD_W = $clog2(HOLD_DEPTH);
  localparam int HOLD_CNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int HELD_W = $clog2(NUM_LINE * BANK_CELLS + 1);
  localparam int SKEW_W = 16;
  localparam int TIMEOUT_W = 20;
  localparam int RETRY_W = 4;

  // registers
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int LINE_CNT = 16;
  localparam int GLOBAL_CNT = 8;
  localparam int NUM_CNT = NUM_LINE * LINE_CNT + GLOBAL_CNT;
  localparam int NUM_IRQ = 5;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_OWN_MAC_LO = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_OWN_MAC_HI = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_OWN_IP = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] REG_OWN_PORT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_GW_MAC_LO = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_GW_MAC_HI = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_SKEW_WINDOW = 12'h02c;
  localparam logic [APB_ADDR_W-1:0] REG_RETX_TIMEOUT = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_RETX_LIMITS = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_FREE_CELLS = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_HOLD_FREE = 12'h03c;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BASE = 12'h100;
  localparam int CNT_STRIDE = 8;
  localparam logic [APB_ADDR_W-1:0] REG_CH_BASE = 12'h800;
  localparam int CH_STRIDE = 64;

  localparam logic [APB_ADDR_W-1:0] CHREG_CTRL = 12'h00;
  localparam logic [APB_ADDR_W-1:0] CHREG_GROUP_IP = 12'h04;
  localparam logic [APB_ADDR_W-1:0] CHREG_GROUP_PORT = 12'h08;
  localparam logic [APB_ADDR_W-1:0] CHREG_SERVER_IP = 12'h0c;
  localparam logic [APB_ADDR_W-1:0] CHREG_SERVER_PORT = 12'h10;
  localparam logic [APB_ADDR_W-1:0] CHREG_HOLD_LIMIT = 12'h14;
  localparam logic [APB_ADDR_W-1:0] CHREG_SESSION0 = 12'h18;
  localparam logic [APB_ADDR_W-1:0] CHREG_SESSION1 = 12'h1c;
  localparam logic [APB_ADDR_W-1:0] CHREG_SESSION2 = 12'h20;
  localparam logic [APB_ADDR_W-1:0] CHREG_START_LO = 12'h24;
  localparam logic [APB_ADDR_W-1:0] CHREG_START_HI = 12'h28;
  localparam logic [APB_ADDR_W-1:0] CHREG_STATUS = 12'h30;
  localparam logic [APB_ADDR_W-1:0] CHREG_E_LO = 12'h34;
  localparam logic [APB_ADDR_W-1:0] CHREG_E_HI = 12'h38;

  localparam logic [31:0] FEED_ID = 32'h4644_0100;

  // register fields
  localparam int CTRL_CNT_CLR = 1;
  localparam int CH_CTRL_ENABLE = 0;
  localparam int CH_CTRL_LEARN = 1;
  localparam int CH_CTRL_RETX = 2;
  localparam int RETX_RETRIES_LSB = 0;
  localparam int RETX_MAX_COUNT_LSB = 16;

  typedef enum logic [2:0] {
    IRQ_GAP      = 3'd0,
    IRQ_END      = 3'd1,
    IRQ_OVERFLOW = 3'd2,
    IRQ_ERROR    = 3'd3,
    IRQ_DRAINED  = 3'd4
  } irq_e;

  // counters of one line, index k = LINE_CNT * line + cnt
  typedef enum logic [3:0] {
    CNT_FRAMES      = 4'd0,
    CNT_RECORD      = 4'd1,
    CNT_CONTROL     = 4'd2,
    CNT_DUPLICATE   = 4'd3,
    CNT_ERR_TUSER   = 4'd4,
    CNT_ERR_LENGTH  = 4'd5,
    CNT_ERR_IPV4    = 4'd6,
    CNT_ERR_PROTO   = 4'd7,
    CNT_ERR_FRAG    = 4'd8,
    CNT_ERR_CHANNEL = 4'd9,
    CNT_ERR_SESSION = 4'd10,
    CNT_OVF_CELLS   = 4'd11,
    CNT_OVF_HOLD    = 4'd12,
    CNT_DRAIN       = 4'd13,
    CNT_RESYNC      = 4'd14,
    CNT_RETX        = 4'd15
  } line_cnt_e;

  // global counters, index k = NUM_LINE * LINE_CNT + cnt
  typedef enum logic [2:0] {
    CNT_REC_DATA     = 3'd0,
    CNT_REC_GAP      = 3'd1,
    CNT_REC_END      = 3'd2,
    CNT_MSG_LOST     = 3'd3,
    CNT_REQUESTS     = 3'd4,
    CNT_RETX_TIMEOUT = 3'd5,
    CNT_REC_STALL    = 3'd6,
    CNT_SEQ_STALL    = 3'd7
  } global_cnt_e;

  // channel modes
  typedef enum logic [2:0] {
    MODE_OFF     = 3'd0,
    MODE_ARMED   = 3'd1,
    MODE_RUN     = 3'd2,
    MODE_WAIT    = 3'd3,
    MODE_RECOVER = 3'd4,
    MODE_ENDED   = 3'd5
  } mode_e;

  typedef enum logic [0:0] {
    LINE_A = 1'b0,
    LINE_B = 1'b1
  } line_e;

  // arrival events, one a frame that reached admission
  typedef enum logic [1:0] {
    ARR_DATA      = 2'd0,
    ARR_HEARTBEAT = 2'd1,
    ARR_END       = 2'd2,
    ARR_DROP      = 2'd3
  } arr_kind_e;

  typedef struct packed {
    arr_kind_e            kind;
    logic                 retx;
    logic [CH_W-1:0]      ch;
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0]     seq;
    logic [SEQ_W-1:0]     seq_end;
    logic [MSG_CNT_W-1:0] count;
    logic [PAY_W-1:0]     pay_bytes;
    logic [CELL_W-1:0]    first_cell;
    logic [NCELL_W-1:0]   cells;
  } arrival_t;

  // records
  typedef enum logic [1:0] {
    REC_DATA = 2'd1,
    REC_GAP  = 2'd2,
    REC_END  = 2'd3
  } rec_type_e;

  typedef enum logic [1:0] {
    SRC_LINE_A = 2'd0,
    SRC_LINE_B = 2'd1,
    SRC_RETX_A = 2'd2,
    SRC_RETX_B = 2'd3
  } rec_src_e;

  typedef struct packed {
    rec_type_e            rtype;
    logic [CH_W-1:0]      ch;
    rec_src_e             src;
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0]     seq;
    logic [MSG_CNT_W-1:0] count;
    logic [MSG_CNT_W-1:0] skip;
    logic [PAY_W-1:0]     pay_bytes;
    logic [CELL_W-1:0]    first_cell;
    logic [NCELL_W-1:0]   cells;
    logic [SEQ_W-1:0]     lost_seq;
    logic [SEQ_W-1:0]     lost_count;
  } record_t;

  // byte offsets of the record header beat
  localparam int RH_TYPE = 0;
  localparam int RH_CHANNEL = 1;
  localparam int RH_SOURCE = 2;
  localparam int RH_COUNT = 4;
  localparam int RH_SKIP = 6;
  localparam int RH_SEQ = 8;
  localparam int RH_PAY_BYTES = 16;
  localparam int RH_LOST_SEQ = 24;
  localparam int RH_LOST_COUNT = 32;
  localparam int RH_SESSION = 40;

  // packets to free, by following links
  typedef struct packed {
    logic [CELL_W-1:0]  first_cell;
    logic [NCELL_W-1:0] cells;
  } free_t;

  // retransmission requests
  typedef struct packed {
    logic [CH_W-1:0]      ch;
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0]     seq;
    logic [MSG_CNT_W-1:0] count;
  } retx_req_t;

  // settings
  typedef struct packed {
    logic [MAC_W-1:0]     own_mac;
    logic [IP_W-1:0]      own_ip;
    logic [PORT_W-1:0]    own_port;
    logic [MAC_W-1:0]     gw_mac;
    logic [SKEW_W-1:0]    skew_window;
    logic [TIMEOUT_W-1:0] retx_timeout;
    logic [RETRY_W-1:0]   retx_retries;
    logic [MSG_CNT_W-1:0] retx_max_count;
  } global_cfg_t;

  typedef struct packed {
    logic                 enable;
    logic                 learn;
    logic                 retx_en;
    logic [IP_W-1:0]      group_ip;
    logic [PORT_W-1:0]    group_port;
    logic [IP_W-1:0]      server_ip;
    logic [PORT_W-1:0]    server_port;
    logic [HELD_W-1:0]    hold_limit;
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0]     start;
  } ch_cfg_t;

  // channel state seen by the lines
  typedef struct packed {
    logic                 accept;
    logic                 learn_any;
    logic                 dup_check;
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0]     expected;
  } ch_view_t;

  // channel status for the registers
  typedef struct packed {
    mode_e             mode;
    logic              draining;
    logic              learned;
    logic [HELD_W-1:0] held;
    logic [SEQ_W-1:0]  expected;
  } ch_status_t;

endpackage
