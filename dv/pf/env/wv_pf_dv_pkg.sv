package wv_pf_dv_pkg;

  // block constants
  localparam int WORDS = 16;
  localparam int TRACKS = 16;
  localparam int JETS = 8;
  localparam int CLUSTERS = 8;
  localparam int OBJECTS = JETS + CLUSTERS;
  localparam int LATENCY_EXTRA = 38;
  localparam int MAX_TRACK_WAIT = 15;
  localparam bit [31:0] CRC_POLYNOMIAL = 32'h04C1_1DB7;
  localparam bit [31:0] CRC_START = 32'hFFFF_FFFF;
  localparam bit [31:0] ID_VALUE = 32'h5750_0100;
  localparam bit [3:0] CALO_LANE_ID_RESET = 4'h8;
  localparam bit [3:0] TRACK_LANE_ID_RESET = 4'hA;
  localparam bit [3:0] OUT_LANE_ID_RESET = 4'hB;

  // lanes
  localparam int CALO = 0;
  localparam int TRACK = 1;
  localparam int LANES = 2;

  // register map
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_BUILD = 16'h0004;
  localparam bit [15:0] REG_CTRL = 16'h0008;
  localparam bit [15:0] REG_STATUS = 16'h000C;
  localparam bit [15:0] REG_CALO_LANE_ID = 16'h0010;
  localparam bit [15:0] REG_TRACK_LANE_ID = 16'h0014;
  localparam bit [15:0] REG_OUT_LANE_ID = 16'h0018;
  localparam bit [15:0] REG_SETTING_BASE = 16'h0020;
  localparam bit [15:0] REG_COUNTER_BASE = 16'h0080;
  localparam bit [31:0] CTRL_PUPPI_EN = 32'h1;
  localparam bit [31:0] CTRL_COUNT_CLEAR = 32'h2;

  // pass settings in address order from REG_SETTING_BASE
  localparam int DZ_MAX = 0;
  localparam int QUALITY_MIN = 1;
  localparam int R_EM2 = 2;
  localparam int R_HAD2 = 3;
  localparam int R0_2 = 4;
  localparam int RMIN2 = 5;
  localparam int TRACK_PT_MAX = 6;
  localparam int ELE_TOL_SHIFT = 7;
  localparam int PHOTON_PT_MIN = 8;
  localparam int NEUTRAL_PT_MIN = 9;
  localparam int OUT_PT_MIN = 10;
  localparam int ALPHA_ZERO_PHOTON = 11;
  localparam int SLOPE_PHOTON = 12;
  localparam int ALPHA_ZERO_NEUTRAL = 13;
  localparam int SLOPE_NEUTRAL = 14;
  localparam int SETTINGS = 15;

  // counters in address order from REG_COUNTER_BASE
  localparam int CALO_FRAMES_IN = 0;
  localparam int TRACK_FRAMES_IN = 1;
  localparam int FRAMES_OUT = 2;
  localparam int CALO_CRC_ERR = 3;
  localparam int CALO_FRAMING_ERR = 4;
  localparam int CALO_STRAYS = 5;
  localparam int CALO_LOST = 6;
  localparam int CALO_UPSTREAM_ERR = 7;
  localparam int TRACK_CRC_ERR = 8;
  localparam int TRACK_FRAMING_ERR = 9;
  localparam int TRACK_STRAYS = 10;
  localparam int TRACK_LOST = 11;
  localparam int TRACK_MISSING = 12;
  localparam int TRACK_DROPPED = 13;
  localparam int TRACK_UNUSED = 14;
  localparam int FAKE_TRACKS = 15;
  localparam int NO_VERTEX = 16;
  localparam int COUNTERS = 17;

  // output candidate types
  localparam bit [2:0] TYPE_EMPTY = 3'd0;
  localparam bit [2:0] TYPE_CHARGED_HADRON = 3'd1;
  localparam bit [2:0] TYPE_ELECTRON = 3'd2;
  localparam bit [2:0] TYPE_PILE_UP = 3'd3;
  localparam bit [2:0] TYPE_NEUTRAL_HADRON = 3'd4;
  localparam bit [2:0] TYPE_PHOTON = 3'd5;

  // output flag bits
  localparam int FLAG_LANE_ERROR = 0;
  localparam int FLAG_CALO_ERROR = 1;
  localparam int FLAG_TRACK_MISSING = 2;
  localparam int FLAG_TRACK_ERROR = 3;
  localparam int FLAG_NO_VERTEX = 4;

  localparam int APB_WAIT_LIMIT = 200;
  localparam longint NEVER = -64'sd1000000;

  // one cycle of a lane's pins
  typedef struct packed {
    bit valid;
    bit [63:0] data;
    bit [3:0] sideband;
  } wv_pf_word_t;

  // one predicted output word
  typedef struct {
    bit [63:0] data;
    bit [3:0] sideband;
    int pass;
    int word;
  } wv_pf_tx_expect_t;

  // register values of one cycle
  typedef struct packed {
    bit puppi_en;
    bit [3:0] calo_lane_id;
    bit [3:0] track_lane_id;
    bit [3:0] out_lane_id;
    bit [SETTINGS-1:0][31:0] value;
  } wv_pf_regs_t;

  typedef struct {
    bit [31:0] rdata;
    bit slverr;
    int waits;
    longint setup;
    longint done;
    bit completed;
  } wv_pf_apb_result_t;

  function automatic string counter_name(int counter);
    case (counter)
      CALO_FRAMES_IN: return "CALO_FRAMES_IN";
      TRACK_FRAMES_IN: return "TRACK_FRAMES_IN";
      FRAMES_OUT: return "FRAMES_OUT";
      CALO_CRC_ERR: return "CALO_CRC_ERR";
      CALO_FRAMING_ERR: return "CALO_FRAMING_ERR";
      CALO_STRAYS: return "CALO_STRAYS";
      CALO_LOST: return "CALO_LOST";
      CALO_UPSTREAM_ERR: return "CALO_UPSTREAM_ERR";
      TRACK_CRC_ERR: return "TRACK_CRC_ERR";
      TRACK_FRAMING_ERR: return "TRACK_FRAMING_ERR";
      TRACK_STRAYS: return "TRACK_STRAYS";
      TRACK_LOST: return "TRACK_LOST";
      TRACK_MISSING: return "TRACK_MISSING";
      TRACK_DROPPED: return "TRACK_DROPPED";
      TRACK_UNUSED: return "TRACK_UNUSED";
      FAKE_TRACKS: return "FAKE_TRACKS";
      default: return "NO_VERTEX";
    endcase
  endfunction

  function automatic bit [15:0] counter_address(int counter);
    return REG_COUNTER_BASE + 16'(4 * counter);
  endfunction

  function automatic longint unsigned counter_limit(int counter);
    if (counter inside {CALO_FRAMES_IN, TRACK_FRAMES_IN, FRAMES_OUT, FAKE_TRACKS})
      return 64'hFFFF_FFFF;
    return 64'hFFFF;
  endfunction

  function automatic string setting_name(int setting);
    case (setting)
      DZ_MAX: return "DZ_MAX";
      QUALITY_MIN: return "QUALITY_MIN";
      R_EM2: return "R_EM2";
      R_HAD2: return "R_HAD2";
      R0_2: return "R0_2";
      RMIN2: return "RMIN2";
      TRACK_PT_MAX: return "TRACK_PT_MAX";
      ELE_TOL_SHIFT: return "ELE_TOL_SHIFT";
      PHOTON_PT_MIN: return "PHOTON_PT_MIN";
      NEUTRAL_PT_MIN: return "NEUTRAL_PT_MIN";
      OUT_PT_MIN: return "OUT_PT_MIN";
      ALPHA_ZERO_PHOTON: return "ALPHA_ZERO_PHOTON";
      SLOPE_PHOTON: return "SLOPE_PHOTON";
      ALPHA_ZERO_NEUTRAL: return "ALPHA_ZERO_NEUTRAL";
      default: return "SLOPE_NEUTRAL";
    endcase
  endfunction

  function automatic bit [15:0] setting_address(int setting);
    return REG_SETTING_BASE + 16'(4 * setting);
  endfunction

  function automatic bit [31:0] setting_mask(int setting);
    case (setting)
      DZ_MAX: return 32'h3FF;
      QUALITY_MIN: return 32'h7;
      R_EM2, R_HAD2, R0_2, RMIN2: return 32'h1FFF;
      TRACK_PT_MAX: return 32'hFFFF;
      ELE_TOL_SHIFT: return 32'h1F;
      PHOTON_PT_MIN, NEUTRAL_PT_MIN, OUT_PT_MIN: return 32'h1F_FFFF;
      default: return 32'hFF;
    endcase
  endfunction

  function automatic bit [31:0] setting_reset(int setting);
    case (setting)
      DZ_MAX: return 32;
      QUALITY_MIN: return 1;
      R_EM2: return 4;
      R_HAD2: return 64;
      R0_2: return 144;
      RMIN2: return 1;
      TRACK_PT_MAX: return 32'hFFFF;
      ELE_TOL_SHIFT: return 2;
      PHOTON_PT_MIN, NEUTRAL_PT_MIN, OUT_PT_MIN: return 1;
      default: return 64;
    endcase
  endfunction

  function automatic int latency(int track_wait);
    return track_wait + LATENCY_EXTRA;
  endfunction

  `include "wv_pf_dv_check.svh"
  `include "wv_pf_dv_random.svh"
  `include "wv_pf_dv_frame.svh"
  `include "wv_pf_dv_numerics.svh"
  `include "wv_pf_dv_header.svh"
  `include "wv_pf_dv_stim.svh"
  `include "wv_pf_dv_receiver.svh"
  `include "wv_pf_dv_model.svh"
  `include "wv_pf_dv_lane_tx.svh"
  `include "wv_pf_dv_apb_host.svh"
  `include "wv_pf_dv_tx_checker.svh"
  `include "wv_pf_dv_env.svh"
  `include "wv_pf_dv_test.svh"

endpackage
