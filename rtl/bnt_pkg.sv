package bnt_pkg;

  // axi
  localparam int ADDR_W = 64;
  localparam int DATA_W = 512;
  localparam int STRB_W = DATA_W / 8;
  localparam int ID_W = 6;
  localparam int NUM_ID = 1 << ID_W;
  localparam int LEN_W = 8;
  localparam int AWUSER_W = 8;
  localparam int WUSER_W = 1;
  localparam int SIZE_W = 3;
  localparam int BURST_TYPE_W = 2;

  localparam int AWUSER_STASH = 0;
  localparam int AWUSER_CORE_LSB = 1;
  localparam int AWUSER_RELAXED = 7;

  localparam logic [BURST_TYPE_W-1:0] BURST_FIXED = 2'b00;
  localparam logic [BURST_TYPE_W-1:0] BURST_INCR = 2'b01;
  localparam logic [BURST_TYPE_W-1:0] BURST_WRAP = 2'b10;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // line
  localparam int LINE_BYTES = 64;
  localparam int OFFS_W = 6;
  localparam int LADDR_W = ADDR_W - OFFS_W;
  localparam int CORE_W = 6;

  // sizes
  localparam int NUM_TRK = 128;
  localparam int NUM_CHAIN = 16;
  localparam int NUM_SLOT = 128;
  localparam int NUM_RD = 16;
  localparam int NUM_BURST = 64;
  localparam int NUM_WIN = 8;
  localparam int CQ_DEPTH = 32;
  localparam int OLD_SLOT_RESERVE = 16;
  localparam int AGE_LIMIT = 32;

  localparam int CHAIN_W = $clog2(NUM_CHAIN);
  localparam int SLOT_W = $clog2(NUM_SLOT);
  localparam int RD_W = $clog2(NUM_RD);
  localparam int BURST_W = $clog2(NUM_BURST);

  // host port
  localparam int HP_TAG_W = 7;
  localparam int SNP_TAG_W = 8;

  typedef enum logic [1:0] {
    REQ_OWN     = 2'd0,
    REQ_OWN_D   = 2'd1,
    REQ_RD_ONCE = 2'd2
  } req_op_e;

  typedef enum logic [0:0] {
    WD_WB       = 1'b0,
    WD_WR_STASH = 1'b1
  } wd_op_e;

  typedef enum logic [1:0] {
    SR_MISS     = 2'd0,
    SR_INV      = 2'd1,
    SR_INV_DATA = 2'd2,
    SR_WB_PEND  = 2'd3
  } sr_op_e;

  typedef enum logic [0:0] {
    RDD_GRANT_D = 1'b0,
    RDD_RD_DATA = 1'b1
  } rdd_op_e;

  // tracker ownership
  typedef enum logic [1:0] {
    OWN_IDLE = 2'd0,
    OWN_PEND = 2'd1,
    OWN_HELD = 2'd2
  } own_e;

  // one line segment from the splitter
  typedef struct packed {
    logic [LADDR_W-1:0] laddr;
    logic [CHAIN_W-1:0] chain;
    logic [BURST_W-1:0] burst;
    logic               relaxed;
    logic               stash;
    logic [CORE_W-1:0]  core;
    logic               covered;
    logic               last;
  } seg_t;

  // live tracker state
  typedef struct packed {
    logic               act;
    logic [LADDR_W-1:0] laddr;
    logic [CHAIN_W-1:0] chain;
    logic [BURST_W-1:0] burst;
    logic               relaxed;
    logic               stash;
    logic [CORE_W-1:0]  core;
    logic               covered;
    logic               last;
    logic               tail;
    logic               wait_pred;
    own_e               own;
    logic               need_d;
    logic               upg;
    logic               old_vld;
    logic [SLOT_W-1:0]  old_slot;
    logic               old_here;
    logic               data_done;
    logic [SLOT_W-1:0]  data_slot;
    logic               full;
    logic               be_only;
    logic               wpoison;
    logic               opoison;
    logic [1:0]         losses;
    logic               starved;
    logic               rereq_wait;
    logic               committed;
    logic               posted;
    logic               unlinked;
  } trk_t;

  // stash steering window
  typedef struct packed {
    logic               en;
    logic [CORE_W-1:0]  core;
    logic [LADDR_W-1:0] base;
    logic [LADDR_W-1:0] limit;
  } win_t;

  // event counters
  typedef enum logic [3:0] {
    CNT_COMMIT  = 4'd0,
    CNT_STASH   = 4'd1,
    CNT_BERR    = 4'd2,
    CNT_RERR    = 4'd3,
    CNT_POISON  = 4'd4,
    CNT_SNOOP   = 4'd5,
    CNT_SNP_HIT = 4'd6,
    CNT_LOSS    = 4'd7,
    CNT_STARVE  = 4'd8,
    CNT_RD_HOME = 4'd9,
    CNT_RD_BUF  = 4'd10,
    CNT_PERR    = 4'd11
  } cnt_e;
  localparam int NUM_CNT = 12;

  // interrupt causes
  localparam int IRQ_PERR = 0;
  localparam int IRQ_BERR = 1;
  localparam int IRQ_RERR = 2;
  localparam int IRQ_POISON = 3;
  localparam int IRQ_STARVE = 4;
  localparam int NUM_IRQ = 5;

  // protocol error causes
  localparam int PERR_GRANT = 0;
  localparam int PERR_GRANT_D = 1;
  localparam int PERR_RD_DATA = 2;
  localparam int NUM_PERR = 3;

  // register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_PARAM0 = 12'h004;
  localparam logic [11:0] REG_PARAM1 = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_PERR_STATUS = 12'h028;
  localparam logic [11:0] REG_WIN_BASE = 12'h100;
  localparam int WIN_STRIDE = 32;
  localparam logic [11:0] REG_CNT_BASE = 12'h200;
  localparam int CNT_STRIDE = 8;

  localparam logic [31:0] ID_VALUE = 32'h424e_5401;

  // vector helpers
  // A vector of width bits is passed zero-extended to VECTOR_W bits, and the caller keeps the
  // low width bits of the result. The loops stop at width, which keeps simulation fast.
  // These are functions of the package, not of a parameterized class, because Yosys's slang
  // front end fails on two widths of one class in a design.
  localparam int VECTOR_W = 256;
  localparam int VECTOR_IDX_W = $clog2(VECTOR_W);

  // bits at and above the lowest set bit, log depth
  function automatic logic [VECTOR_W-1:0] vector_fill_up(input logic [VECTOR_W-1:0] vec,
                                                         input int width);
    logic [VECTOR_W-1:0] acc;
    acc = vec;
    for (int s = 1; s < width; s = s * 2) begin
      acc = acc | (acc << s);
    end
    return acc;
  endfunction

  // bits at and below the highest set bit, log depth
  function automatic logic [VECTOR_W-1:0] vector_fill_down(input logic [VECTOR_W-1:0] vec,
                                                           input int width);
    logic [VECTOR_W-1:0] acc;
    acc = vec;
    for (int s = 1; s < width; s = s * 2) begin
      acc = acc | (acc >> s);
    end
    return acc;
  endfunction

  // one-hot to index
  function automatic logic [VECTOR_IDX_W-1:0] vector_encode(input logic [VECTOR_W-1:0] onehot,
                                                            input int width);
    logic [VECTOR_IDX_W-1:0] acc;
    acc = '0;
    for (int i = 0; i < width; i++) begin
      if (onehot[i]) begin
        acc = acc | VECTOR_IDX_W'(i);
      end
    end
    return acc;
  endfunction

endpackage
