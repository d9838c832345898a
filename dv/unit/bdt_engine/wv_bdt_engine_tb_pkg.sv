package wv_bdt_engine_tb_pkg;
  import wv_bdt_pkg::*;

  localparam int unsigned MAX_NODES = (1 << MAX_TREE_DEPTH) - 1;
  localparam int unsigned MAX_LEAVES = 1 << MAX_TREE_DEPTH;
  localparam int FEATURE_MAX = (1 << FEATURE_W) - 1;
  localparam int THRESHOLD_MAX = (1 << THRESHOLD_W) - 1;
  localparam int LEAF_MIN = -(1 << (LEAF_W - 1));
  localparam int LEAF_MAX = (1 << (LEAF_W - 1)) - 1;
  localparam int BIAS_MIN = -(1 << (BIAS_W - 1));
  localparam int BIAS_MAX = (1 << (BIAS_W - 1)) - 1;
  localparam int SCORE_MIN = -(1 << (SCORE_W - 1));
  localparam int SCORE_MAX = (1 << (SCORE_W - 1)) - 1;
  localparam int OUT_MIN = -(1 << (OUT_SCORE_W - 1));
  localparam int OUT_MAX = (1 << (OUT_SCORE_W - 1)) - 1;
  localparam int SHIFT_COUNT = 1 << SHIFT_W;
  localparam int FRAME_POSITIONS = 1 << POSITION_W;

  typedef feature_t [NUM_FEATURES-1:0] features_t;
  typedef logic [MAX_TREE_DEPTH-1:0] path_t[MAX_TREES];

  // splitmix64, identical under every simulator for one seed
  class wv_bdt_random;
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

  function automatic int clamp(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // two's complement value of the low width bits
  function automatic int signed_field(longint unsigned bits, int width);
    longint unsigned mask = (64'd1 << width) - 1;
    longint unsigned field = bits & mask;
    if (field >= (64'd1 << (width - 1))) return int'(longint'(field) - longint'(64'd1 << width));
    return int'(field);
  endfunction

  // floor(value / 2^shift), by division so that the reference does not lean on >>>
  function automatic int floor_shift(int value, int shift);
    int divisor = 1 << shift;
    if (value >= 0) return value / divisor;
    return -((-value + divisor - 1) / divisor);
  endfunction

  function automatic bit goes_right(int unsigned value, int unsigned threshold);
    return value >= threshold;
  endfunction

  function automatic result_t result_of(int total, logic [SCORE_W-1:0] pass_thr,
                                        logic [SHIFT_W-1:0] shift);
    result_t result;
    result.pass  = total >= signed_field(pass_thr, SCORE_W);
    result.score = OUT_SCORE_W'(clamp(floor_shift(total, int'(shift)), OUT_MIN, OUT_MAX));
    return result;
  endfunction

  function automatic int heap_node(int level, int index);
    return (1 << level) - 1 + index;
  endfunction

  // nodes, leaves and biases of both forests
  class wv_bdt_model;
    int unsigned feature[NUM_CLASSES][MAX_TREES][MAX_NODES];
    int unsigned threshold[NUM_CLASSES][MAX_TREES][MAX_NODES];
    int leaf[NUM_CLASSES][MAX_TREES][MAX_LEAVES];
    int bias[NUM_CLASSES];

    function wv_bdt_model copy();
      wv_bdt_model twin = new();
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        twin.bias[cls] = bias[cls];
        for (int tree = 0; tree < MAX_TREES; tree++) begin
          for (int node = 0; node < MAX_NODES; node++) begin
            twin.feature[cls][tree][node]   = feature[cls][tree][node];
            twin.threshold[cls][tree][node] = threshold[cls][tree][node];
          end
          for (int leaf_index = 0; leaf_index < MAX_LEAVES; leaf_index++) begin
            twin.leaf[cls][tree][leaf_index] = leaf[cls][tree][leaf_index];
          end
        end
      end
      return twin;
    endfunction

    function void take_class(wv_bdt_model source, int cls);
      bias[cls] = source.bias[cls];
      for (int tree = 0; tree < MAX_TREES; tree++) begin
        for (int node = 0; node < MAX_NODES; node++) begin
          feature[cls][tree][node]   = source.feature[cls][tree][node];
          threshold[cls][tree][node] = source.threshold[cls][tree][node];
        end
        for (int leaf_index = 0; leaf_index < MAX_LEAVES; leaf_index++) begin
          leaf[cls][tree][leaf_index] = source.leaf[cls][tree][leaf_index];
        end
      end
    endfunction

    function int walk(int cls, int tree, int depth, features_t values);
      int index = 0;
      for (int level = 0; level < depth; level++) begin
        int node = heap_node(level, index);
        index = 2 * index +
            int'(goes_right(values[feature[cls][tree][node]], threshold[cls][tree][node]));
      end
      return index;
    endfunction

    function int score(int cls, int trees, int depth, features_t values);
      int total = bias[cls];
      for (int tree = 0; tree < trees; tree++) begin
        total += leaf[cls][tree][walk(cls, tree, depth, values)];
      end
      return total;
    endfunction
  endclass

  // one cycle of stimulus: a slot of a frame or an idle cycle, or a reset
  class wv_bdt_slot;
    tag_t tag;
    features_t values;
    // a model that goes with this slot's frame, copied level by level or at once
    wv_bdt_model model;
    bit at_once;
    // score configuration loaded for a first slot
    bit has_cfg;
    score_cfg_t cfg;
    int unsigned reset_cycles;
  endclass

  // one part of a model copied to the store ports in one cycle
  class wv_bdt_copy;
    longint cycle;
    int part;
    wv_bdt_model source;

    function new(longint when, int which, wv_bdt_model from);
      cycle  = when;
      part   = which;
      source = from;
    endfunction
  endclass

  // a candidate on its way through the engine and the score unit
  class wv_bdt_flight;
    tag_t tag;
    features_t values;
    longint cycle;
    int index[MAX_TREES];
    int total;
    result_t result;
  endclass

  `include "wv_bdt_engine_env.svh"

endpackage
