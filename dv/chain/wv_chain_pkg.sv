package wv_chain_pkg;
  import wv_dv_pkg::*;

  // classifier constants, from its interface specification
  localparam int BDT_LATENCY = 11;
  localparam int CLASSES = 2;
  localparam int CLASS_JET = 0;
  localparam int CLASS_EG = 1;
  localparam int JETS = 8;
  localparam int EG_FIRST_WORD = 8;
  localparam int RESULT_FIRST_WORD = 4;
  localparam int NUM_FEATURES = 8;
  localparam int CODE_IN_BITS = 23;
  localparam int SCORE_BITS = 18;
  localparam int LEAF_BITS = 12;
  localparam int BIAS_BITS = 16;
  localparam int MAX_TREES = 16;
  localparam int MAX_DEPTH = 7;
  localparam int MAX_NODES = 127;
  localparam int MAX_LEAVES = 128;
  localparam int RX_LANE_ID_RESET_VALUE = 8;
  localparam int TX_LANE_ID_RESET_VALUE = 9;

  localparam bit [15:0] BDT_ID = 16'h0000;
  localparam bit [15:0] BDT_BUILD = 16'h0004;
  localparam bit [15:0] BDT_CTRL = 16'h0008;
  localparam bit [15:0] BDT_STATUS = 16'h000C;
  localparam bit [15:0] BDT_RX_LANE_ID = 16'h0010;
  localparam bit [15:0] BDT_TX_LANE_ID = 16'h0014;
  localparam bit [15:0] BDT_JET_PASS_THR = 16'h0020;
  localparam bit [15:0] BDT_EG_PASS_THR = 16'h0024;
  localparam bit [15:0] BDT_JET_SHIFT = 16'h0028;
  localparam bit [15:0] BDT_EG_SHIFT = 16'h002C;
  localparam bit [15:0] BDT_JET_BIAS = 16'h0030;
  localparam bit [15:0] BDT_EG_BIAS = 16'h0034;
  localparam bit [15:0] BDT_FRAMES_IN = 16'h0040;
  localparam bit [15:0] BDT_FRAMES_OUT = 16'h0044;
  localparam bit [15:0] BDT_CRC_ERR = 16'h0048;
  localparam bit [15:0] BDT_FRAMING_ERR = 16'h004C;
  localparam bit [15:0] BDT_STRAYS = 16'h0050;
  localparam bit [15:0] BDT_LOST_FRAMES = 16'h0054;
  localparam bit [15:0] BDT_JET_PASSES = 16'h0058;
  localparam bit [15:0] BDT_EG_PASSES = 16'h005C;

  function automatic bit [15:0] node_address(int cls, int tree, int n);
    return 16'(32'h4000 + 32'h4000 * cls + 32'h400 * tree + 4 * n);
  endfunction

  function automatic bit [15:0] leaf_address(int cls, int tree, int j);
    return 16'(32'h4200 + 32'h4000 * cls + 32'h400 * tree + 4 * j);
  endfunction

  // input lane quiet for this long ends a run
  localparam int QUIET_CYCLES = 64;
  localparam int DRAIN_LIMIT = 4000;

  // generated cases
  localparam bit [31:0] FOREST_MAGIC = 32'h5742_4654;
  localparam bit [31:0] FRAMES_MAGIC = 32'h5742_4656;
  localparam int FOREST_WORDS = 8 + CLASSES * (3 + MAX_TREES * (MAX_NODES + MAX_LEAVES)) + 1;
  localparam int FRAME_CHECK_WORDS = 2 + 64 * 2 * WORDS;

  // showers, as the trainer draws them
  localparam int SHOWERS_PER_TICK = 4;
  localparam int SHOWER_SPACING = 5;
  localparam real ENERGY_LOW = 40.0;
  localparam real ENERGY_OCTAVES = 7.0;
  localparam int MATCH_DISTANCE = 2;

  `include "wv_chain_forest.svh"
  `include "wv_chain_showers.svh"
  `include "wv_chain_model.svh"
  `include "wv_chain_env.svh"
  `include "wv_chain_test.svh"

endpackage
