package wv_pf_core_tb_pkg;
  import wv_pf_pkg::*;

  // pass timing, in cycles after the pass start
  localparam int PASS_SPACING = NUM_TRACKS;
  localparam int TRACK_OFFSET = STAGE_READER_OUT;
  localparam int FAKE_OFFSET = STAGE_FAKE;
  localparam int CHARGED_OFFSET = STAGE_CHARGED_OUT;
  localparam int HANDOFF_OFFSET = HANDOFF_CYCLE;

  // field ranges
  localparam int COORD_MAX = (1 << POS_W) - 1;
  localparam int GRID_MAX = (1 << COL_W) - 1;
  localparam int DR2_LIMIT = 2 * (COORD_MAX - 1) * (COORD_MAX - 1);
  localparam int DR2_FIELD_MAX = (1 << DR2_W) - 1;
  localparam int PT_MAX = (1 << PT_W) - 1;
  localparam int CAND_PT_MAX = (1 << CAND_PT_W) - 1;
  localparam int ALPHA_PT_MAX = (1 << PT_SAT_W) - 1;
  localparam int Z_MIN = -(1 << (Z_W - 1));
  localparam int Z_MAX = (1 << (Z_W - 1)) - 1;
  localparam int DZ_FIELD_MAX = (1 << DZ_W) - 1;
  localparam int QUALITY_MAX = (1 << QUALITY_W) - 1;
  localparam int J_MAX = (1 << J_W) - 1;
  localparam int G_MAX = (1 << G_W) - 1;
  localparam int SHIFT_MAX = (1 << ELE_TOL_W) - 1;
  localparam int NEUTRAL_PT_MAX = (1 << NEUTRAL_PT_W) - 1;

  // PUPPI sum, two guard bits below the 8 fraction bits of alpha
  localparam int ALPHA_GUARD_BITS = 2;
  localparam longint ALPHA_SUM_LIMIT = longint'(1) << 34;
  localparam int SWEEP_PT_MAX = 64;

  // layout of a pass record in the model's vectors, one 64-bit word each
  localparam int VECTOR_MAGIC = 32'h5750_4641;
  localparam int NUM_SETTINGS = 17;
  localparam int RECORD_SPACING = 0;
  localparam int RECORD_SETTINGS = 1;
  localparam int RECORD_CALO = RECORD_SETTINGS + NUM_SETTINGS;
  localparam int RECORD_TRACKS = RECORD_CALO + NUM_OBJECTS;
  localparam int RECORD_LINKED = RECORD_TRACKS + NUM_TRACKS;
  localparam int RECORD_ALPHA = RECORD_LINKED + NUM_OBJECTS;
  localparam int RECORD_ALPHA_DOUBLE = RECORD_ALPHA + NUM_OBJECTS;
  localparam int RECORD_RESIDUAL = RECORD_ALPHA_DOUBLE + NUM_OBJECTS;
  localparam int RECORD_RESIDUAL_CLAMPED = RECORD_RESIDUAL + NUM_OBJECTS;
  localparam int RECORD_WORDS = RECORD_RESIDUAL_CLAMPED + NUM_OBJECTS;

  // splitmix64, identical under every simulator for one seed
  class wv_pf_random;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed;
    endfunction

    function bit [63:0] next64();
      bit [63:0] z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(next64() % 64'(limit));
    endfunction

    function int range(int low, int high);
      return low + int'(below($unsigned(high - low + 1)));
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // reference arithmetic

  function automatic int object_eta(object_t object);
    return 4 * int'(object.col) + 2;
  endfunction

  function automatic int object_phi(object_t object);
    return 4 * int'(object.row) + 2;
  endfunction

  function automatic int delta_r2(track_t track, object_t object);
    int deta = int'(track.eta) - object_eta(object);
    int dphi = int'(track.phi) - object_phi(object);
    return deta * deta + dphi * dphi;
  endfunction

  function automatic int signed_z(logic [Z_W-1:0] z);
    if (z[Z_W-1]) return int'(z) - (1 << Z_W);
    return int'(z);
  endfunction

  function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int leading_one(int value);
    int position = 0;
    for (int bit_index = 0; bit_index < 31; bit_index++) begin
      if (((value >> bit_index) & 1) != 0) position = bit_index;
    end
    return position;
  endfunction

  // round(2^15 / (m + 0.5)) in integers; 2^16 / (2m + 1) is never halfway, so the
  // floor of the quotient plus one half is exact
  function automatic int inverse(int mantissa);
    return (2 * 65536 + 2 * mantissa + 1) / (2 * (2 * mantissa + 1));
  endfunction

  // one term of the PUPPI sum, in units of 2^-10
  function automatic longint alpha_term(int pt, int distance);
    int p = pt > ALPHA_PT_MAX ? ALPHA_PT_MAX : pt;
    int e = leading_one(distance);
    int mantissa = (distance * 128) / (1 << e);
    longint product = longint'(p) * longint'(p) * longint'(inverse(mantissa)) * 4;
    return product / (longint'(1) << e);
  endfunction

  function automatic longint alpha_of_sum(longint sum);
    return sum / (longint'(1) << ALPHA_GUARD_BITS);
  endfunction

  function automatic real alpha_exact(int pt, int distance);
    int p = pt > ALPHA_PT_MAX ? ALPHA_PT_MAX : pt;
    return real'(p) * real'(p) * 256.0 / real'(distance);
  endfunction

  function automatic longint electron_limit(logic [ENERGY_W-1:0] energy, int shift);
    longint g = longint'(energy);
    return g + (g >> shift);
  endfunction

  // calo and track words of the lane formats, as the model's vectors carry them
  function automatic object_t object_of_word(int index, logic [63:0] word);
    object_t object;
    if (index < EG_FIRST) begin
      object.energy = word[JET_VALUE_LSB+:J_W];
      object.row = word[JET_ROW_LSB+:ROW_W];
      object.col = word[JET_COL_LSB+:COL_W];
      object.valid = word[JET_VALID_BIT];
    end else begin
      object.energy = ENERGY_W'(word[EG_G_LSB+:G_W]);
      object.row = word[EG_ROW_LSB+:ROW_W];
      object.col = word[EG_COL_LSB+:COL_W];
      object.valid = word[EG_VALID_BIT];
    end
    return object;
  endfunction

  function automatic pass_cfg_t cfg_of_words(logic [63:0] words[NUM_SETTINGS]);
    pass_cfg_t cfg;
    cfg.puppi_en = words[0][0];
    cfg.out_lane_id = words[1][3:0];
    cfg.dz_max = words[2][DZ_W-1:0];
    cfg.quality_min = words[3][QUALITY_W-1:0];
    cfg.r_em2 = words[4][DR2_W-1:0];
    cfg.r_had2 = words[5][DR2_W-1:0];
    cfg.r0_2 = words[6][DR2_W-1:0];
    cfg.rmin2 = words[7][DR2_W-1:0];
    cfg.track_pt_max = words[8][PT_W-1:0];
    cfg.ele_tol_shift = words[9][ELE_TOL_W-1:0];
    cfg.photon_pt_min = words[10][NEUTRAL_PT_W-1:0];
    cfg.neutral_pt_min = words[11][NEUTRAL_PT_W-1:0];
    cfg.out_pt_min = words[12][NEUTRAL_PT_W-1:0];
    cfg.alpha_zero_photon = words[13][CODE_W-1:0];
    cfg.slope_photon = words[14][SLOPE_W-1:0];
    cfg.alpha_zero_neutral = words[15][CODE_W-1:0];
    cfg.slope_neutral = words[16][SLOPE_W-1:0];
    return cfg;
  endfunction

  function automatic string cfg_text(pass_cfg_t cfg);
    return $sformatf(
        {
          "(puppi %0d lane %0d dz %0d quality %0d r_em2 %0d r_had2 %0d r0_2 %0d rmin2 %0d ",
          "pt_max %0d shift %0d photon %0d neutral %0d out %0d az_photon %0d slope_photon %0d ",
          "az_neutral %0d slope_neutral %0d)"
        },
        cfg.puppi_en,
        cfg.out_lane_id,
        cfg.dz_max,
        cfg.quality_min,
        cfg.r_em2,
        cfg.r_had2,
        cfg.r0_2,
        cfg.rmin2,
        cfg.track_pt_max,
        cfg.ele_tol_shift,
        cfg.photon_pt_min,
        cfg.neutral_pt_min,
        cfg.out_pt_min,
        cfg.alpha_zero_photon,
        cfg.slope_photon,
        cfg.alpha_zero_neutral,
        cfg.slope_neutral
    );
  endfunction

  function automatic string object_text(object_t object);
    return $sformatf("(valid %b row %0d col %0d energy %0d)", object.valid, object.row, object.col,
                     object.energy);
  endfunction

  function automatic string candidate_text(candidate_t candidate);
    return $sformatf(
        "(type %0d pt %0d eta %0d phi %0d charge %b)",
        candidate.kind,
        candidate.pt,
        candidate.eta,
        candidate.phi,
        candidate.charge
    );
  endfunction

  function automatic string track_text(track_t track);
    return $sformatf(
        "(valid %b pt %0d eta %0d phi %0d z0 %0d quality %0d charge %b)",
        track.valid,
        track.pt,
        track.eta,
        track.phi,
        signed_z(
            track.z0
        ),
        track.quality,
        track.charge
    );
  endfunction

  // one pass: stimulus, schedule and reference results
  class wv_pf_pass;
    string label;
    int number;

    // cycles from the previous pass start, or from the release of a reset
    int spacing;
    // reset asserted in cycle start + reset_offset for reset_cycles cycles, none when negative
    int reset_offset;
    int reset_cycles;

    pass_cfg_t cfg;
    vertex_t vertex;
    object_t objects[NUM_OBJECTS];
    track_t tracks[NUM_TRACKS];

    longint start;
    longint cut;

    bit used[NUM_TRACKS];
    bit primary[NUM_TRACKS];
    bit fake[NUM_TRACKS];
    int link[NUM_TRACKS];
    candidate_t charged[NUM_TRACKS];
    longint linked[NUM_OBJECTS];
    longint alpha_sum[NUM_OBJECTS];
    longint alpha[NUM_OBJECTS];
    real alpha_double[NUM_OBJECTS];
    int alpha_terms[NUM_OBJECTS];
    // pT and distance of the first term, and whether every later term repeats them
    int alpha_term_pt[NUM_OBJECTS];
    int alpha_term_distance[NUM_OBJECTS];
    bit alpha_equal[NUM_OBJECTS];

    bit from_vectors;
    string vector_case;
    int vector_index;
    longint vector_linked[NUM_OBJECTS];
    longint vector_alpha[NUM_OBJECTS];
    real vector_alpha_double[NUM_OBJECTS];

    function new(string name);
      label = name;
      spacing = PASS_SPACING;
      reset_offset = -1;
      reset_cycles = 0;
      cfg = '0;
      vertex = '0;
      foreach (objects[i]) objects[i] = '0;
      foreach (tracks[j]) tracks[j] = '0;
      from_vectors = 1'b0;
    endfunction
  endclass

  `include "wv_pf_core_env.svh"

endpackage
