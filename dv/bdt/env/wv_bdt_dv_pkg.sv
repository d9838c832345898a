package wv_bdt_dv_pkg;

  // block constants
  localparam int WORDS = 16;
  localparam int LATENCY = 11;
  localparam int JETS = 8;
  localparam int CLASSES = 2;
  localparam int FEATURES = 8;
  localparam int MAX_TREES = 16;
  localparam int MAX_DEPTH = 7;
  localparam int MAX_LEAVES = 128;
  localparam bit [31:0] CRC_POLYNOMIAL = 32'h04C1_1DB7;
  localparam bit [31:0] CRC_START = 32'hFFFF_FFFF;
  localparam bit [31:0] ID_VALUE = 32'h5742_0100;
  localparam bit [3:0] RX_LANE_ID_RESET = 4'h8;
  localparam bit [3:0] TX_LANE_ID_RESET = 4'h9;

  // register map
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_BUILD = 16'h0004;
  localparam bit [15:0] REG_CTRL = 16'h0008;
  localparam bit [15:0] REG_STATUS = 16'h000C;
  localparam bit [15:0] REG_RX_LANE_ID = 16'h0010;
  localparam bit [15:0] REG_TX_LANE_ID = 16'h0014;
  localparam bit [15:0] REG_JET_PASS_THR = 16'h0020;
  localparam bit [15:0] REG_EG_PASS_THR = 16'h0024;
  localparam bit [15:0] REG_JET_SHIFT = 16'h0028;
  localparam bit [15:0] REG_EG_SHIFT = 16'h002C;
  localparam bit [15:0] REG_JET_BIAS = 16'h0030;
  localparam bit [15:0] REG_EG_BIAS = 16'h0034;
  localparam bit [15:0] REG_COUNTER_BASE = 16'h0040;
  localparam bit [15:0] MODEL_BASE = 16'h4000;
  localparam int MODEL_CLASS_STRIDE = 'h4000;
  localparam int MODEL_TREE_STRIDE = 'h0400;
  localparam int MODEL_LEAF_OFFSET = 'h0200;
  localparam bit [31:0] CTRL_COMMIT = 32'h1;
  localparam bit [31:0] CTRL_COUNT_CLEAR = 32'h2;

  // counters in address order from REG_COUNTER_BASE
  localparam int FRAMES_IN = 0;
  localparam int FRAMES_OUT = 1;
  localparam int CRC_ERR = 2;
  localparam int FRAMING_ERR = 3;
  localparam int STRAYS = 4;
  localparam int LOST_FRAMES = 5;
  localparam int JET_PASSES = 6;
  localparam int EG_PASSES = 7;
  localparam int COUNTERS = 8;

  localparam int UNKNOWN = -1;
  localparam int APB_WAIT_LIMIT = 200;
  localparam longint NEVER = -64'sd1000000;

  typedef bit [FEATURES-1:0][11:0] wv_bdt_features_t;

  // one cycle of the input lane
  typedef struct packed {
    bit valid;
    bit [63:0] data;
    bit [3:0] sideband;
  } wv_bdt_word_t;

  // one predicted output word
  typedef struct {
    bit [63:0] data;
    bit [3:0] sideband;
    int frame;
    int word;
  } wv_bdt_tx_expect_t;

  // register values in use in one cycle
  typedef struct packed {
    bit [3:0] rx_lane_id;
    bit [3:0] tx_lane_id;
    bit [CLASSES-1:0][17:0] pass_thr;
    bit [CLASSES-1:0][3:0] shift;
  } wv_bdt_held_t;

  typedef struct {
    bit [31:0] rdata;
    bit slverr;
    int waits;
    longint setup;
    longint done;
    bit completed;
  } wv_bdt_apb_result_t;

  function automatic string counter_name(int counter);
    case (counter)
      FRAMES_IN: return "FRAMES_IN";
      FRAMES_OUT: return "FRAMES_OUT";
      CRC_ERR: return "CRC_ERR";
      FRAMING_ERR: return "FRAMING_ERR";
      STRAYS: return "STRAYS";
      LOST_FRAMES: return "LOST_FRAMES";
      JET_PASSES: return "JET_PASSES";
      default: return "EG_PASSES";
    endcase
  endfunction

  function automatic bit [15:0] counter_address(int counter);
    return REG_COUNTER_BASE + 16'(4 * counter);
  endfunction

  function automatic longint unsigned counter_limit(int counter);
    if (counter inside {CRC_ERR, FRAMING_ERR, STRAYS, LOST_FRAMES}) return 64'hFFFF;
    return 64'hFFFF_FFFF;
  endfunction

  `include "wv_bdt_dv_check.svh"
  `include "wv_bdt_dv_random.svh"
  `include "wv_bdt_dv_numerics.svh"
  `include "wv_bdt_dv_frame.svh"
  `include "wv_bdt_dv_forest.svh"
  `include "wv_bdt_dv_header.svh"
  `include "wv_bdt_dv_stim.svh"
  `include "wv_bdt_dv_model.svh"
  `include "wv_bdt_dv_lane_tx.svh"
  `include "wv_bdt_dv_apb_host.svh"
  `include "wv_bdt_dv_tx_checker.svh"
  `include "wv_bdt_dv_env.svh"
  `include "wv_bdt_dv_test.svh"

endpackage
