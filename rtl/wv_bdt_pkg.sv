package wv_bdt_pkg;

  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::PAYLOAD_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pkg::EPOCH_W;
  import wv_pkg::APB_ADDR_W;

  // frame positions
  localparam int unsigned POSITION_W = 4;
  localparam int unsigned JETS_PER_FRAME = 8;
  localparam int unsigned EG_FIRST = 8;

  // parameter limits
  localparam int unsigned MAX_TREES = 16;
  localparam int unsigned MAX_TREE_DEPTH = 7;
  localparam int unsigned NUM_CLASSES = 2;
  localparam int unsigned CLASS_JET = 0;
  localparam int unsigned CLASS_EG = 1;

  // fixed latency, cycles from the slot of input word 15 to output word 0, for every
  // TREE_DEPTH from 1 to MAX_TREE_DEPTH
  localparam int unsigned LATENCY = 11;

  // stage of candidate k, in cycles after its word's slot on the rx pins
  localparam int unsigned STAGE_RX = 1;
  localparam int unsigned STAGE_SUMS = 4;
  localparam int unsigned STAGE_LEVEL0 = 6;
  function automatic int unsigned stage_leaf(int unsigned depth);
    return STAGE_LEVEL0 + depth;
  endfunction
  function automatic int unsigned stage_score(int unsigned depth);
    return STAGE_LEVEL0 + depth + 2;
  endfunction
  function automatic int unsigned stage_result(int unsigned depth);
    return STAGE_LEVEL0 + depth + 3;
  endfunction

  // candidate fields as the trigger processor sends them
  localparam int unsigned J_W = 21;
  localparam int unsigned G_W = 20;
  localparam int unsigned ROW_W = 4;
  localparam int unsigned COL_W = 4;
  localparam int unsigned ET_W = 23;
  localparam int unsigned HT_W = 26;
  localparam int unsigned HT_SHIFT = 3;
  localparam int unsigned SUMMARY_W = 28;
  localparam int unsigned SUMMARY_LSB = 32;

  localparam int unsigned JET_VALUE_LSB = 0;
  localparam int unsigned JET_ROW_LSB = 21;
  localparam int unsigned JET_COL_LSB = 25;
  localparam int unsigned JET_SAT_BIT = 29;
  localparam int unsigned JET_VALID_BIT = 30;

  localparam int unsigned EG_G_LSB = 0;
  localparam int unsigned EG_F3_LSB = 20;
  localparam int unsigned EG_ROW_LSB = 40;
  localparam int unsigned EG_COL_LSB = 44;
  localparam int unsigned EG_SAT_BIT = 48;
  localparam int unsigned EG_ISO_BIT = 49;
  localparam int unsigned EG_VALID_BIT = 50;
  localparam int unsigned EG_RESULT_LSB = 51;

  // features
  localparam int unsigned NUM_FEATURES = 8;
  localparam int unsigned FEATURE_W = 12;
  localparam int unsigned FEATURE_INDEX_W = 3;
  localparam int unsigned CODE_IN_W = 23;
  localparam int unsigned CODE_EXP_W = 4;
  localparam int unsigned CODE_MANT_W = 8;
  localparam int unsigned EM_FRACTION_W = 8;

  typedef logic [FEATURE_W-1:0] feature_t;

  // model words
  localparam int unsigned THRESHOLD_W = 12;
  localparam int unsigned LEAF_W = 12;
  localparam int unsigned BIAS_W = 16;

  typedef struct packed {
    logic [FEATURE_INDEX_W-1:0] feature;
    logic [THRESHOLD_W-1:0] threshold;
  } node_t;

  localparam int unsigned NODE_W = $bits(node_t);

  // scores
  localparam int unsigned SCORE_W = 18;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned OUT_SCORE_W = 8;
  localparam int unsigned RESULT_W = OUT_SCORE_W + 1;

  typedef struct packed {
    logic pass;
    logic [OUT_SCORE_W-1:0] score;
  } result_t;

  // per-class pass threshold and score shift, switched whole at a frame boundary
  typedef struct packed {
    logic [NUM_CLASSES-1:0][SCORE_W-1:0] pass_thr;
    logic [NUM_CLASSES-1:0][SHIFT_W-1:0] shift;
  } score_cfg_t;

  // one slot of the input register: a word of a started frame, or a cycle outside frames
  typedef struct packed {
    logic in_frame;
    logic first;
    logic [POSITION_W-1:0] position;
    logic [PAYLOAD_W-1:0] payload;
    logic [SIDEBAND_W-1:0] sideband;
  } slot_t;

  // region sums of one frame, as received
  typedef struct packed {
    logic [ET_W-1:0] region_et;
    logic [ET_W-1:0] em_et;
    logic [HT_W-1:0] ht;
  } frame_sums_t;

  // frame outcome, at the input register slot of position 15
  typedef struct packed {
    logic valid;
    logic crc_error;
    logic framing_error;
    logic lane_id_error;
  } frame_end_t;

  // candidate tag carried through the feature unit, tree levels and score unit
  typedef struct packed {
    logic in_frame;
    logic first;
    logic valid;
    logic eg;
    logic [POSITION_W-1:0] position;
  } tag_t;

  // receiver events, one cycle each
  typedef struct packed {
    logic frame_in;
    logic crc_error;
    logic framing_error;
    logic stray;
    logic lost;
  } rx_events_t;

  // staging access from control to the model store
  typedef enum logic [1:0] {
    MODEL_NODE = 2'd0,
    MODEL_LEAF = 2'd1,
    MODEL_BIAS = 2'd2
  } model_kind_e;

  localparam int unsigned TREE_INDEX_W = 4;
  localparam int unsigned MODEL_INDEX_W = MAX_TREE_DEPTH;

  typedef struct packed {
    model_kind_e kind;
    logic eg;
    logic [TREE_INDEX_W-1:0] tree;
    logic [MODEL_INDEX_W-1:0] index;
  } model_addr_t;

  // counters
  localparam int unsigned FRAME_COUNT_W = 32;
  localparam int unsigned EVENT_COUNT_W = 16;
  localparam int unsigned PASS_COUNT_W = 32;
  localparam int unsigned PASS_INC_W = 4;

  // register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RX_LANE_ID = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_TX_LANE_ID = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_JET_PASS_THR = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_EG_PASS_THR = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_JET_SHIFT = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] ADDR_EG_SHIFT = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] ADDR_JET_BIAS = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_EG_BIAS = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAMES_IN = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAMES_OUT = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] ADDR_CRC_ERR = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAMING_ERR = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STRAYS = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_FRAMES = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] ADDR_JET_PASSES = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] ADDR_EG_PASSES = 16'h005C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MODEL_BASE = 16'h4000;
  localparam int unsigned MODEL_CLASS_STRIDE = 'h4000;
  localparam int unsigned MODEL_TREE_STRIDE = 'h0400;
  localparam int unsigned MODEL_LEAF_OFFSET = 'h0200;
  localparam logic [31:0] ID_VALUE = 32'h5742_0100;

  // register fields
  localparam int unsigned CTRL_COMMIT_BIT = 0;
  localparam int unsigned CTRL_COUNT_CLEAR_BIT = 1;
  localparam int unsigned STATUS_EPOCH_LSB = 0;
  localparam int unsigned STATUS_PENDING_BIT = 8;
  localparam int unsigned STATUS_CONFIGURED_BIT = 9;
  localparam int unsigned BUILD_TREES_LSB = 0;
  localparam int unsigned BUILD_DEPTH_LSB = 8;
  localparam int unsigned BUILD_LATENCY_LSB = 16;

  // register reset values
  localparam logic [SIDEBAND_W-1:0] RX_LANE_ID_RESET = 4'h8;
  localparam logic [SIDEBAND_W-1:0] TX_LANE_ID_RESET = 4'h9;

  // output sideband flags of the classifier; bits 4:0 are forwarded
  localparam int unsigned FLAGS_FORWARD_W = 5;
  localparam int unsigned FLAG_INPUT_ERROR = 5;
  localparam int unsigned FLAG_UNCONFIGURED = 6;

  // result placement in the output frame
  localparam int unsigned EPOCH_LSB = 18;
  localparam int unsigned RESULT_SUMMARY_FIRST = 4;

  typedef logic [EPOCH_W-1:0] epoch_t;

endpackage
