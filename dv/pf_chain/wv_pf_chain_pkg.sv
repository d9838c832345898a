package wv_pf_chain_pkg;
  import wv_dv_pkg::*;

  // correlator constants, from its interface specification
  localparam int TRACKS = 16;
  localparam int JETS = 8;
  localparam int CLUSTERS = 8;
  localparam int OBJECTS = JETS + CLUSTERS;
  localparam int CHARGED_WORDS = 8;
  localparam int NEUTRAL_FIRST_WORD = 8;
  localparam int PHOTON_FIRST_WORD = 12;
  localparam int LATENCY_EXTRA = 38;
  localparam int WINDOW_EARLY = -17;
  localparam int WINDOW_LATE = -1;
  localparam int CANDIDATE_PT_MAX = 16383;
  localparam int PUPPI_PT_MAX = 1023;
  localparam int WEIGHT_ONE = 256;
  localparam int TRACK_LANE_ID = 'hA;
  localparam int OUT_LANE_ID = 'hB;
  localparam int UPSTREAM_ERROR_FLAG = 5;

  // a PUPPI sum lies within this fraction of the exact sum, or within ALPHA_SLACK LSB of it
  // when that is larger
  localparam real ALPHA_TOLERANCE = 0.01;
  localparam real ALPHA_SLACK = 16.0;

  localparam bit [2:0] TYPE_EMPTY = 3'd0;
  localparam bit [2:0] TYPE_CHARGED_HADRON = 3'd1;
  localparam bit [2:0] TYPE_ELECTRON = 3'd2;
  localparam bit [2:0] TYPE_PILE_UP = 3'd3;
  localparam bit [2:0] TYPE_NEUTRAL_HADRON = 3'd4;
  localparam bit [2:0] TYPE_PHOTON = 3'd5;

  localparam int FLAG_LANE_ERROR = 0;
  localparam int FLAG_CALO_ERROR = 1;
  localparam int FLAG_TRACK_MISSING = 2;
  localparam int FLAG_TRACK_ERROR = 3;
  localparam int FLAG_NO_VERTEX = 4;

  localparam bit [15:0] PF_CTRL = 16'h0008;
  localparam bit [15:0] PF_OUT_LANE_ID = 16'h0018;
  localparam bit [15:0] PF_DZ_MAX = 16'h0020;
  localparam bit [15:0] PF_QUALITY_MIN = 16'h0024;
  localparam bit [15:0] PF_R_EM2 = 16'h0028;
  localparam bit [15:0] PF_R_HAD2 = 16'h002C;
  localparam bit [15:0] PF_R0_2 = 16'h0030;
  localparam bit [15:0] PF_RMIN2 = 16'h0034;
  localparam bit [15:0] PF_TRACK_PT_MAX = 16'h0038;
  localparam bit [15:0] PF_ELE_TOL_SHIFT = 16'h003C;
  localparam bit [15:0] PF_PHOTON_PT_MIN = 16'h0040;
  localparam bit [15:0] PF_NEUTRAL_PT_MIN = 16'h0044;
  localparam bit [15:0] PF_OUT_PT_MIN = 16'h0048;
  localparam bit [15:0] PF_ALPHA_ZERO_PHOTON = 16'h004C;
  localparam bit [15:0] PF_SLOPE_PHOTON = 16'h0050;
  localparam bit [15:0] PF_ALPHA_ZERO_NEUTRAL = 16'h0054;
  localparam bit [15:0] PF_SLOPE_NEUTRAL = 16'h0058;

  // t_T to word 15 of the trigger processor's frame, and the end of a run
  localparam int TRIGGER_TO_WORD15 = LATENCY + WORDS - 1;
  localparam int QUIET_CYCLES = 64;
  localparam int DRAIN_LIMIT = 4000;

  // the shower maker's own draws, which this bench does not use
  localparam int SHOWERS_PER_TICK = 4;
  localparam int SHOWER_SPACING = 5;
  localparam real ENERGY_LOW = 40.0;
  localparam real ENERGY_OCTAVES = 7.0;

  typedef enum int {
    PARTICLE_CHARGED_HADRON,
    PARTICLE_ELECTRON,
    PARTICLE_PHOTON,
    PARTICLE_NEUTRAL_HADRON
  } wv_particle_kind_e;

  // eta and phi in quarter-tower units, pT in the calorimeter's E_T LSB
  typedef struct {
    wv_particle_kind_e kind;
    bit pile_up;
    int eta;
    int phi;
    real pt;
  } wv_particle_t;

  typedef struct {
    bit valid;
    int pt;
    int eta;
    int phi;
    int z0;
    int quality;
    bit charge;
    bit pile_up;
    int particle;
  } wv_track_t;

  typedef struct {
    bit valid;
    longint energy;
    int row;
    int col;
    int eta;
    int phi;
  } wv_object_t;

  `include "wv_chain_showers.svh"
  `include "wv_pf_chain_settings.svh"
  `include "wv_pf_chain_collision.svh"
  `include "wv_pf_chain_physics.svh"
  `include "wv_pf_chain_reference.svh"
  `include "wv_pf_chain_env.svh"
  `include "wv_pf_chain_test.svh"

endpackage
