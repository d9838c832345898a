package wv_pkg;

  // region geometry
  localparam int unsigned NUM_LANES = 8;
  localparam int unsigned NUM_ROWS = 16;
  localparam int unsigned NUM_COLS = 16;
  localparam int unsigned ROW_W = 4;
  localparam int unsigned COL_W = 4;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned COLS_PER_LANE = 2;
  localparam int unsigned CORE_FIRST = 3;
  localparam int unsigned CORE_LAST = 12;
  localparam int unsigned CENTRE_FIRST = 2;
  localparam int unsigned CENTRE_LAST = 13;
  localparam int unsigned NUM_CENTRES = CENTRE_LAST - CENTRE_FIRST + 1;
  localparam int unsigned NUM_PAIRS = 5;

  // lane framing
  localparam int unsigned WORDS_PER_FRAME = 16;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned SIDEBAND_W = 4;
  localparam int unsigned PAYLOAD_W = 60;
  localparam int unsigned WORD_INDEX_LSB = 60;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned CRC_MSG_W = DATA_W + SIDEBAND_W;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'h04C1_1DB7;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam int unsigned TICK_W = 16;
  localparam int unsigned FLAGS_W = 12;
  localparam int unsigned SB_TICK_FIRST = 0;
  localparam int unsigned SB_LANE_ID = 4;
  localparam int unsigned SB_FLAGS_FIRST = 5;
  localparam int unsigned SB_CRC_FIRST = 8;

  // fixed latency, cycles from word 15 of the read-point lane to tx word 0
  localparam int unsigned LATENCY = 22;

  // tower numerics
  localparam int unsigned RAW_W = 15;
  localparam logic [RAW_W-1:0] RAW_FULL_SCALE = '1;
  localparam int unsigned PED_W = 10;
  localparam int unsigned SUB_W = 16;
  localparam int unsigned COEF_W = 14;
  localparam int unsigned COEF_FRAC = 13;
  localparam int unsigned PROD_W = SUB_W + COEF_W;
  localparam int unsigned SOLVE_W = PROD_W + 1;
  localparam int unsigned E_W = 16;
  localparam int unsigned F_W = 16;

  // window and candidate widths
  localparam int unsigned J_W = 21;
  localparam int unsigned G_W = 20;
  localparam int unsigned EM_T_W = 8;
  localparam int unsigned ET_W = 23;
  localparam int unsigned HT_W = 26;
  localparam int unsigned LIST_LEN = 8;

  // coefficient epoch
  localparam int unsigned EPOCH_W = 8;

  // counters
  localparam int unsigned LANE_COUNT_W = 16;
  localparam int unsigned GLOBAL_COUNT_W = 16;
  localparam int unsigned FRAME_COUNT_W = 32;

  // spy buffer
  localparam int unsigned SPY_DEPTH = 128;
  localparam int unsigned SPY_ADDR_W = 7;
  localparam int unsigned SPY_WIDTH = DATA_W + SIDEBAND_W;
  localparam int unsigned SPY_SRC_W = 4;
  localparam logic [SPY_SRC_W-1:0] SPY_SRC_TX = 4'd8;

  // apb
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned TOWER_INDEX_W = ROW_W + COL_W;

  // register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TX_LANE_ID = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_JET_THR = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_EG_THR = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_EM_CUT = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] ADDR_ISO_THR = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] ADDR_HT_THR = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAMES_SENT = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_ADOPTIONS = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] ADDR_STRETCHES = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] ADDR_SPY_CTRL = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] ADDR_LANE_COUNT_BASE = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAGING_BASE = 16'h1000;
  localparam logic [APB_ADDR_W-1:0] ADDR_SPY_BASE = 16'h2000;
  localparam logic [31:0] ID_VALUE = 32'h5756_0100;

  // register reset values
  localparam logic [NUM_LANES-1:0] LANE_EN_RESET = '1;
  localparam logic [3:0] TX_LANE_ID_RESET = 4'h8;
  localparam logic [J_W-1:0] JET_THR_RESET = 21'd1024;
  localparam logic [G_W-1:0] EG_THR_RESET = 20'd512;
  localparam logic [EM_T_W-1:0] EM_CUT_RESET = 8'd192;
  localparam logic [J_W-1:0] ISO_THR_RESET = 21'd256;
  localparam logic [J_W-1:0] HT_THR_RESET = 21'd1024;

  // aligner state as seen in STATUS
  typedef enum logic [1:0] {
    ALIGN_IDLE = 2'd0,
    ALIGN_COLLECT = 2'd1,
    ALIGN_RUN = 2'd2
  } align_state_e;

  // one input lane word
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [SIDEBAND_W-1:0] sideband;
  } lane_word_t;

  // raw tower as carried in a lane payload
  typedef struct packed {
    logic [RAW_W-1:0] c;
    logic [RAW_W-1:0] s;
  } raw_tower_t;

  // coefficients and pedestals of one tower
  typedef struct packed {
    logic [COEF_W-1:0] a_s;
    logic [COEF_W-1:0] a_c;
    logic [COEF_W-1:0] b_s;
    logic [COEF_W-1:0] b_c;
    logic [PED_W-1:0] ped_s;
    logic [PED_W-1:0] ped_c;
  } coef_t;

  // solved tower
  typedef struct packed {
    logic sat;
    logic [F_W-1:0] f;
    logic [E_W-1:0] e;
  } tower_t;

  // one row of raw towers leaving the receiver
  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    raw_tower_t [NUM_COLS-1:0] towers;
  } raw_row_t;

  // one row of solved towers
  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    tower_t [NUM_COLS-1:0] towers;
  } tower_row_t;

  // one row of windows, centres 2 to 13
  typedef struct packed {
    logic [J_W-1:0] j;
    logic [G_W-1:0] g;
    logic [G_W-1:0] f3;
    logic j_sat;
    logic g_sat;
  } window_t;

  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    window_t [NUM_CENTRES-1:0] windows;
  } window_row_t;

  // jet candidate slot
  typedef struct packed {
    logic valid;
    logic [J_W-1:0] value;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic sat;
  } jet_cand_t;

  // e/gamma candidate slot
  typedef struct packed {
    logic valid;
    logic [J_W-1:0] value;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic sat;
    logic iso;
    logic [G_W-1:0] f3;
  } cand_t;

  // per-tick record, started by the receiver and completed by the solver
  typedef struct packed {
    logic [TICK_W-1:0] tick;
    logic [NUM_LANES-1:0] lane_fail;
    logic [NUM_LANES-1:0] out_of_sync;
    logic adopted;
    logic stretched;
    logic moved;
    logic [EPOCH_W-1:0] epoch;
    logic configured;
  } tick_rec_t;

  // thresholds, switched whole at a tick boundary
  typedef struct packed {
    logic [J_W-1:0] jet;
    logic [G_W-1:0] eg;
    logic [EM_T_W-1:0] em_t;
    logic [J_W-1:0] iso;
    logic [J_W-1:0] ht;
  } thresholds_t;

  // per-lane counter events
  typedef struct packed {
    logic crc;
    logic framing;
    logic slip;
    logic skew;
  } lane_events_t;

  // staging access from control to the solver
  typedef enum logic [1:0] {
    STAGE_WORD_A = 2'd0,
    STAGE_WORD_B = 2'd1,
    STAGE_WORD_PED = 2'd2
  } stage_word_e;

  // output frame, jet word
  typedef struct packed {
    logic [27:0] summary;
    logic reserved;
    logic valid;
    logic sat;
    logic [COL_W-1:0] col;
    logic [ROW_W-1:0] row;
    logic [J_W-1:0] value;
  } jet_word_t;

  // output frame, e/gamma word
  typedef struct packed {
    logic [8:0] reserved;
    logic valid;
    logic iso;
    logic sat;
    logic [COL_W-1:0] col;
    logic [ROW_W-1:0] row;
    logic [G_W-1:0] f3;
    logic [G_W-1:0] value;
  } eg_word_t;

  // status summary carried in jet word 3
  typedef struct packed {
    logic moved;
    logic stretched;
    logic adopted;
    logic configured;
    logic [EPOCH_W-1:0] epoch;
    logic [NUM_LANES-1:0] out_of_sync;
    logic [NUM_LANES-1:0] lane_fail;
  } status_summary_t;

  // output sideband flags
  localparam int unsigned FLAG_LANE_ERROR = 0;
  localparam int unsigned FLAG_ADOPTED = 1;
  localparam int unsigned FLAG_STRETCHED = 2;
  localparam int unsigned FLAG_UNCONFIGURED = 3;
  localparam int unsigned FLAG_MOVED = 4;

endpackage
