package wv_pf_pkg;

  import wv_pkg::SIDEBAND_W;
  import wv_pkg::TICK_W;
  import wv_pkg::FLAGS_W;
  import wv_pkg::APB_ADDR_W;

  // frame contents
  localparam int unsigned NUM_JETS = 8;
  localparam int unsigned NUM_EG = 8;
  localparam int unsigned NUM_OBJECTS = NUM_JETS + NUM_EG;
  localparam int unsigned EG_FIRST = NUM_JETS;
  localparam int unsigned NUM_TRACKS = 16;
  localparam int unsigned TRACK_INDEX_W = 4;
  localparam int unsigned OBJECT_INDEX_W = 4;
  localparam int unsigned KIND_INDEX_W = 3;
  localparam int unsigned NUM_CALO_SLOTS = 2;
  localparam int unsigned NUM_TRACK_SLOTS = 2;

  // parameter limits
  localparam int unsigned MAX_TRACK_WAIT = 15;
  localparam int unsigned TRACK_WAIT_W = 4;

  // cycles from the slot of calo word 15 (c) to output word 0 are TRACK_WAIT + LATENCY_EXTRA
  localparam int unsigned LATENCY_EXTRA = 38;
  function automatic int unsigned latency(int unsigned track_wait);
    return track_wait + LATENCY_EXTRA;
  endfunction

  // Interface timing between units, in cycles after the pass start p = c + TRACK_WAIT + 1.
  // Track j of a pass is on the reader's output in p + 1 + j, its fake event in p + 6 + j and
  // its charged candidate on the pass core's output in p + 7 + j. The accumulators are handed
  // over in p + 22, and output word 0 leaves in p + 37.
  localparam int unsigned STAGE_READER_OUT = 1;
  localparam int unsigned STAGE_FAKE = 6;
  localparam int unsigned STAGE_CHARGED_OUT = 7;
  localparam int unsigned HANDOFF_CYCLE = 22;
  localparam int unsigned TX_CYCLE = LATENCY_EXTRA - 1;

  // calo candidate fields, as the trigger processor sends them
  localparam int unsigned J_W = 21;
  localparam int unsigned G_W = 20;
  localparam int unsigned ROW_W = 4;
  localparam int unsigned COL_W = 4;
  localparam int unsigned ENERGY_W = J_W;

  localparam int unsigned JET_VALUE_LSB = 0;
  localparam int unsigned JET_ROW_LSB = 21;
  localparam int unsigned JET_COL_LSB = 25;
  localparam int unsigned JET_VALID_BIT = 30;

  localparam int unsigned EG_G_LSB = 0;
  localparam int unsigned EG_ROW_LSB = 40;
  localparam int unsigned EG_COL_LSB = 44;
  localparam int unsigned EG_VALID_BIT = 50;

  // calo input flags, bit positions in the 12-bit flag field
  localparam int unsigned IN_FLAG_LANE_ERROR = 0;
  localparam int unsigned IN_FLAG_UPSTREAM_ERROR = 5;

  // object positions, quarter-tower units
  localparam int unsigned POS_W = 6;
  localparam int unsigned DELTA_W = POS_W + 1;
  localparam int unsigned DR2_W = 13;

  // track word fields
  localparam int unsigned PT_W = 16;
  localparam int unsigned Z_W = 10;
  localparam int unsigned QUALITY_W = 3;
  localparam int unsigned TRACK_W = 43;
  localparam int unsigned VERTEX_Z_LSB = 43;
  localparam int unsigned VERTEX_VALID_BIT = 53;
  localparam int unsigned TRACK_WORD_W = 54;

  // bits 42:0 of a track word
  typedef struct packed {
    logic valid;
    logic charge;
    logic [QUALITY_W-1:0] quality;
    logic [Z_W-1:0] z0;
    logic [POS_W-1:0] phi;
    logic [POS_W-1:0] eta;
    logic [PT_W-1:0] pt;
  } track_t;

  // one calo object; energy is J for jets and G, zero-extended, for e/γ clusters
  typedef struct packed {
    logic valid;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [ENERGY_W-1:0] energy;
  } object_t;

  // arithmetic widths
  localparam int unsigned PT_SAT_W = 10;
  localparam int unsigned PT2_W = 2 * PT_SAT_W;
  localparam int unsigned INV_INDEX_W = 7;
  localparam int unsigned INV_W = 8;
  localparam int unsigned ALPHA_W = 32;
  localparam int unsigned ALPHA_FRAC_W = 8;
  localparam int unsigned ALPHA_GUARD_W = 2;
  localparam int unsigned ALPHA_SUM_W = ALPHA_W + ALPHA_GUARD_W;
  localparam int unsigned LINKED_W = PT_W + TRACK_INDEX_W;
  localparam int unsigned RESIDUAL_W = 25;
  localparam int unsigned NEUTRAL_PT_W = J_W;
  localparam int unsigned CODE_W = 8;
  localparam int unsigned SLOPE_W = 8;
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned WEIGHT_ONE = 256;
  localparam int unsigned DZ_W = 10;
  localparam int unsigned ELE_TOL_W = 5;

  // output candidates
  localparam int unsigned CAND_PT_W = 14;
  localparam int unsigned CAND_W = 30;
  localparam int unsigned CANDS_PER_WORD = 2;
  localparam int unsigned CHARGED_WORDS = NUM_TRACKS / CANDS_PER_WORD;
  localparam int unsigned NEUTRAL_FIRST_WORD = CHARGED_WORDS;
  localparam int unsigned PHOTON_FIRST_WORD = NEUTRAL_FIRST_WORD + NUM_JETS / CANDS_PER_WORD;

  typedef enum logic [2:0] {
    TYPE_EMPTY = 3'd0,
    TYPE_CHARGED_HADRON = 3'd1,
    TYPE_ELECTRON = 3'd2,
    TYPE_CHARGED_PILE_UP = 3'd3,
    TYPE_NEUTRAL_HADRON = 3'd4,
    TYPE_PHOTON = 3'd5
  } cand_type_e;

  typedef struct packed {
    logic charge;
    cand_type_e kind;
    logic [POS_W-1:0] phi;
    logic [POS_W-1:0] eta;
    logic [CAND_PT_W-1:0] pt;
  } candidate_t;

  // output flags
  localparam int unsigned FLAG_LANE_ERROR = 0;
  localparam int unsigned FLAG_CALO_ERROR = 1;
  localparam int unsigned FLAG_TRACK_MISSING = 2;
  localparam int unsigned FLAG_TRACK_ERROR = 3;
  localparam int unsigned FLAG_NO_VERTEX = 4;

  // settings of one pass, sampled at its start
  typedef struct packed {
    logic puppi_en;
    logic [SIDEBAND_W-1:0] out_lane_id;
    logic [DZ_W-1:0] dz_max;
    logic [QUALITY_W-1:0] quality_min;
    logic [DR2_W-1:0] r_em2;
    logic [DR2_W-1:0] r_had2;
    logic [DR2_W-1:0] r0_2;
    logic [DR2_W-1:0] rmin2;
    logic [PT_W-1:0] track_pt_max;
    logic [ELE_TOL_W-1:0] ele_tol_shift;
    logic [NEUTRAL_PT_W-1:0] photon_pt_min;
    logic [NEUTRAL_PT_W-1:0] neutral_pt_min;
    logic [NEUTRAL_PT_W-1:0] out_pt_min;
    logic [CODE_W-1:0] alpha_zero_photon;
    logic [SLOPE_W-1:0] slope_photon;
    logic [CODE_W-1:0] alpha_zero_neutral;
    logic [SLOPE_W-1:0] slope_neutral;
  } pass_cfg_t;

  // one track of a pass on its way down the pipeline
  typedef struct packed {
    logic valid;
    logic first;
    logic [TRACK_INDEX_W-1:0] index;
    track_t track;
  } pass_track_t;

  // vertex of a pass, held from p + 1 to the next pass start
  typedef struct packed {
    logic [Z_W-1:0] z;
    logic valid;
  } vertex_t;

  // what the output frame of a pass carries besides its candidates
  typedef struct packed {
    logic [TICK_W-1:0] tick;
    logic [SIDEBAND_W-1:0] out_lane_id;
    logic lane_error;
    logic calo_error;
    logic track_missing;
    logic track_error;
    logic no_vertex;
  } pass_header_t;

  // charged candidate of one track
  typedef struct packed {
    logic valid;
    logic [TRACK_INDEX_W-1:0] index;
    candidate_t candidate;
  } charged_out_t;

  // events for the counters, one cycle each
  typedef struct packed {logic upstream_error;} calo_events_t;

  typedef struct packed {
    logic dropped;
    logic unused;
  } slot_events_t;

  typedef struct packed {
    logic missing;
    logic no_vertex;
  } pass_events_t;

  // track slot states, as STATUS shows them
  typedef enum logic [1:0] {
    SLOT_EMPTY = 2'd0,
    SLOT_WRITING = 2'd1,
    SLOT_COMPLETE = 2'd2
  } slot_state_e;

  // in the order of the STATUS bits
  typedef struct packed {
    logic used;
    logic good;
    slot_state_e state;
  } slot_status_t;

  // counters
  localparam int unsigned FRAME_COUNT_W = 32;
  localparam int unsigned EVENT_COUNT_W = 16;
  localparam int unsigned FAKE_COUNT_W = 32;

  // register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CALO_LANE_ID = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK_LANE_ID = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] ADDR_OUT_LANE_ID = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] ADDR_DZ_MAX = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUALITY_MIN = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] ADDR_R_EM2 = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] ADDR_R_HAD2 = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] ADDR_R0_2 = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] ADDR_RMIN2 = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK_PT_MAX = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] ADDR_ELE_TOL_SHIFT = 16'h003C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PHOTON_PT_MIN = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] ADDR_NEUTRAL_PT_MIN = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] ADDR_OUT_PT_MIN = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] ADDR_ALPHA_ZERO_PHOTON = 16'h004C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOPE_PHOTON = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] ADDR_ALPHA_ZERO_NEUTRAL = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLOPE_NEUTRAL = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] ADDR_CALO_FRAMES_IN = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK_FRAMES_IN = 16'h0084;
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAMES_OUT = 16'h0088;
  localparam logic [APB_ADDR_W-1:0] ADDR_CALO_CRC_ERR = 16'h008C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CALO_FRAMING_ERR = 16'h0090;
  localparam logic [APB_ADDR_W-1:0] ADDR_CALO_STRAYS = 16'h0094;
  localparam logic [APB_ADDR_W-1:0] ADDR_CALO_LOST = 16'h0098;
  localparam logic [APB_ADDR_W-1:0] ADDR_CALO_UPSTREAM_ERR = 16'h009C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK_CRC_ERR = 16'h00A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK_FRAMING_ERR = 16'h00A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK_STRAYS = 16'h00A8;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK_LOST = 16'h00AC;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK_MISSING = 16'h00B0;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK_DROPPED = 16'h00B4;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRACK_UNUSED = 16'h00B8;
  localparam logic [APB_ADDR_W-1:0] ADDR_FAKE_TRACKS = 16'h00BC;
  localparam logic [APB_ADDR_W-1:0] ADDR_NO_VERTEX = 16'h00C0;
  localparam logic [31:0] ID_VALUE = 32'h5750_0100;

  // register fields
  localparam int unsigned CTRL_PUPPI_EN_BIT = 0;
  localparam int unsigned CTRL_COUNT_CLEAR_BIT = 1;
  localparam int unsigned BUILD_TRACK_WAIT_LSB = 0;
  localparam int unsigned BUILD_LATENCY_LSB = 16;
  localparam int unsigned STATUS_SLOT_W = 4;
  localparam int unsigned STATUS_TURN_BIT = 8;

  // register reset values
  localparam logic PUPPI_EN_RESET = 1'b1;
  localparam logic [SIDEBAND_W-1:0] CALO_LANE_ID_RESET = 4'h8;
  localparam logic [SIDEBAND_W-1:0] TRACK_LANE_ID_RESET = 4'hA;
  localparam logic [SIDEBAND_W-1:0] OUT_LANE_ID_RESET = 4'hB;
  localparam logic [DZ_W-1:0] DZ_MAX_RESET = 10'd32;
  localparam logic [QUALITY_W-1:0] QUALITY_MIN_RESET = 3'd1;
  localparam logic [DR2_W-1:0] R_EM2_RESET = 13'd4;
  localparam logic [DR2_W-1:0] R_HAD2_RESET = 13'd64;
  localparam logic [DR2_W-1:0] R0_2_RESET = 13'd144;
  localparam logic [DR2_W-1:0] RMIN2_RESET = 13'd1;
  localparam logic [PT_W-1:0] TRACK_PT_MAX_RESET = 16'hFFFF;
  localparam logic [ELE_TOL_W-1:0] ELE_TOL_SHIFT_RESET = 5'd2;
  localparam logic [NEUTRAL_PT_W-1:0] PHOTON_PT_MIN_RESET = 21'd1;
  localparam logic [NEUTRAL_PT_W-1:0] NEUTRAL_PT_MIN_RESET = 21'd1;
  localparam logic [NEUTRAL_PT_W-1:0] OUT_PT_MIN_RESET = 21'd1;
  localparam logic [CODE_W-1:0] ALPHA_ZERO_RESET = 8'd64;
  localparam logic [SLOPE_W-1:0] SLOPE_RESET = 8'd64;

endpackage
