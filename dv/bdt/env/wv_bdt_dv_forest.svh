// nodes, leaves and biases of both forests
class wv_bdt_forest;
  int trees;
  int depth;
  bit [2:0] feature[CLASSES][MAX_TREES][MAX_LEAVES];
  bit [11:0] threshold[CLASSES][MAX_TREES][MAX_LEAVES];
  bit [11:0] leaf[CLASSES][MAX_TREES][MAX_LEAVES];
  bit [15:0] bias[CLASSES];
  bit node_known[CLASSES][MAX_TREES][MAX_LEAVES];
  bit leaf_known[CLASSES][MAX_TREES][MAX_LEAVES];
  bit bias_known[CLASSES];

  function new(int trees, int depth);
    this.trees = trees;
    this.depth = depth;
    forget();
  endfunction

  function int nodes();
    return (1 << depth) - 1;
  endfunction

  function int leaves();
    return 1 << depth;
  endfunction

  function void forget();
    for (int c = 0; c < CLASSES; c++) begin
      bias_known[c] = 0;
      for (int t = 0; t < MAX_TREES; t++) begin
        for (int n = 0; n < MAX_LEAVES; n++) begin
          node_known[c][t][n] = 0;
          leaf_known[c][t][n] = 0;
        end
      end
    end
  endfunction

  function bit fully_known();
    for (int c = 0; c < CLASSES; c++) begin
      if (!bias_known[c]) return 0;
      for (int t = 0; t < trees; t++) begin
        for (int n = 0; n < nodes(); n++) if (!node_known[c][t][n]) return 0;
        for (int j = 0; j < leaves(); j++) if (!leaf_known[c][t][j]) return 0;
      end
    end
    return 1;
  endfunction

  function void set_node(int c, int t, int n, bit [2:0] index, bit [11:0] value);
    feature[c][t][n] = index;
    threshold[c][t][n] = value;
    node_known[c][t][n] = 1;
  endfunction

  function void set_leaf(int c, int t, int j, bit [11:0] value);
    leaf[c][t][j] = value;
    leaf_known[c][t][j] = 1;
  endfunction

  function void set_bias(int c, bit [15:0] value);
    bias[c] = value;
    bias_known[c] = 1;
  endfunction

  // register images
  function bit [31:0] node_word(int c, int t, int n);
    return {17'h0, feature[c][t][n], threshold[c][t][n]};
  endfunction

  function bit [31:0] leaf_word(int c, int t, int j);
    return {20'h0, leaf[c][t][j]};
  endfunction

  function int leaf_index(int c, int t, wv_bdt_features_t x);
    int i = 0;
    for (int level = 0; level < depth; level++) begin
      int n = (1 << level) - 1 + i;
      i = 2 * i + ((x[feature[c][t][n]] >= threshold[c][t][n]) ? 1 : 0);
    end
    return i;
  endfunction

  function int score(int c, wv_bdt_features_t x);
    int total = signed_value(32'(bias[c]), 16);
    for (int t = 0; t < trees; t++) total += signed_value(32'(leaf[c][t][leaf_index(c, t, x)]), 12);
    return total;
  endfunction

  // Copy in loops, because Verilator expands a whole-array copy into one C++ statement an
  // element, and for these arrays that took minutes to compile.
  function wv_bdt_forest copy();
    wv_bdt_forest other = new(trees, depth);
    for (int c = 0; c < CLASSES; c++) begin
      other.bias[c] = bias[c];
      other.bias_known[c] = bias_known[c];
      for (int t = 0; t < MAX_TREES; t++) begin
        for (int n = 0; n < MAX_LEAVES; n++) begin
          other.feature[c][t][n] = feature[c][t][n];
          other.threshold[c][t][n] = threshold[c][t][n];
          other.leaf[c][t][n] = leaf[c][t][n];
          other.node_known[c][t][n] = node_known[c][t][n];
          other.leaf_known[c][t][n] = leaf_known[c][t][n];
        end
      end
    end
    return other;
  endfunction
endclass

// model window addresses
function automatic bit [15:0] node_address(int c, int t, int n);
  return MODEL_BASE + 16'(MODEL_CLASS_STRIDE * c + MODEL_TREE_STRIDE * t + 4 * n);
endfunction

function automatic bit [15:0] leaf_address(int c, int t, int j);
  return MODEL_BASE + 16'(MODEL_CLASS_STRIDE * c + MODEL_TREE_STRIDE * t + MODEL_LEAF_OFFSET + 4 * j);
endfunction

function automatic bit [15:0] bias_address(int c);
  return c == 0 ? REG_JET_BIAS : REG_EG_BIAS;
endfunction
