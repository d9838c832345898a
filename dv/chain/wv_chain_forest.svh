// float code of an unsigned value of up to 23 bits
function automatic int unsigned float_code(longint unsigned x);
  int lead = CODE_IN_BITS - 1;
  if (x < 512) return int'(x);
  while (x[lead] == 1'b0) lead--;
  return ((lead - 7) << 8) | int'((x >> (lead - 8)) & 64'hFF);
endfunction

function automatic int unsigned em_fraction(int unsigned g, int unsigned f3);
  longint unsigned fraction;
  if (g == 0) return 0;
  fraction = (64'(f3) * 256) / 64'(g);
  return fraction > 255 ? 255 : int'(fraction);
endfunction

function automatic int sign_extend(bit [31:0] value, int bits);
  bit [31:0] sign = 32'h1 << (bits - 1);
  bit [31:0] field = value & ((32'h1 << bits) - 1);
  return int'((field ^ sign) - sign);
endfunction

// the eight features of candidate k from the 16 payloads of its frame
function automatic void candidate_features(bit [59:0] payload[WORDS], int k,
                                           output int unsigned x[NUM_FEATURES]);
  longint unsigned region_et = 64'(payload[0][54:32]);
  longint unsigned em_et = 64'(payload[1][54:32]);
  longint unsigned ht = 64'(payload[2][57:32]);
  bit [59:0] word = payload[k];
  if (k < JETS) begin
    x[0] = float_code(64'(word[20:0]));
    x[1] = word[28:25];
    x[2] = word[24:21];
    x[3] = word[29];
    x[4] = k;
    x[5] = float_code(region_et);
    x[6] = float_code(em_et);
    x[7] = float_code(ht >> 3);
  end else begin
    x[0] = float_code(64'(word[19:0]));
    x[1] = float_code(64'(word[39:20]));
    x[2] = em_fraction(word[19:0], word[39:20]);
    x[3] = word[49];
    x[4] = word[48];
    x[5] = word[47:44];
    x[6] = float_code(region_et);
    x[7] = float_code(ht >> 3);
  end
endfunction

function automatic bit candidate_valid(bit [59:0] word, int k);
  return k < JETS ? word[30] : word[50];
endfunction

// nodes, leaves and biases of both forests, one copy
class wv_chain_weights;
  bit [14:0] node[CLASSES][MAX_TREES][MAX_NODES];
  int leaf[CLASSES][MAX_TREES][MAX_LEAVES];
  int bias[CLASSES];

  function wv_chain_weights copy();
    wv_chain_weights other = new();
    other.node = node;
    other.leaf = leaf;
    other.bias = bias;
    return other;
  endfunction

  // exact sum of the bias and the leaf reached in every tree
  function int score(int cls, int unsigned x[NUM_FEATURES], int trees, int depth);
    int sum = bias[cls];
    for (int t = 0; t < trees; t++) begin
      int i = 0;
      for (int level = 0; level < depth; level++) begin
        bit [14:0] entry = node[cls][t][(1<<level)-1+i];
        i = 2 * i + ((x[entry[14:12]] >= int'(entry[11:0])) ? 1 : 0);
      end
      sum += leaf[cls][t][i];
    end
    return sign_extend(32'(sum), SCORE_BITS);
  endfunction
endclass

function automatic bit [8:0] result_field(int score, int pass_thr, int shift);
  int scaled = score >>> shift;
  if (scaled > 127) scaled = 127;
  if (scaled < -128) scaled = -128;
  return {score >= pass_thr, 8'(scaled)};
endfunction

// the trained forest and the settings it was trained with, as the generated case gives them
class wv_forest;
  int trees;
  int depth;
  int unsigned tp_jet_thr;
  int unsigned tp_eg_thr;
  int unsigned tp_em_cut;
  int unsigned tp_iso_thr;
  int unsigned tp_ht_thr;
  int pass_thr[CLASSES];
  int shift[CLASSES];
  wv_chain_weights weights;

  // a word that the file did not fill keeps bit 32
  function bit load(string path);
    bit [32:0] words[FOREST_WORDS];
    int at = 0;
    int length;
    foreach (words[i]) words[i] = 33'h1_0000_0000;
    $readmemh(path, words);
    if (words[0] != 33'(FOREST_MAGIC)) begin
      check(0, $sformatf("no forest at %s", path));
      return 0;
    end
    trees = int'(words[1][31:0]);
    depth = int'(words[2][31:0]);
    if (trees < 1 || trees > MAX_TREES || depth < 1 || depth > MAX_DEPTH) begin
      check(0, $sformatf("forest at %s: %0d trees of depth %0d", path, trees, depth));
      return 0;
    end
    length = 8 + CLASSES * (3 + trees * ((1 << depth) - 1 + (1 << depth)));
    if (length > FOREST_WORDS || words[length-1][32] || (length < FOREST_WORDS && !words[length][32])) begin
      check(0, $sformatf("forest at %s does not hold %0d words", path, length));
      return 0;
    end
    tp_jet_thr = words[3][31:0];
    tp_eg_thr = words[4][31:0];
    tp_em_cut = words[5][31:0];
    tp_iso_thr = words[6][31:0];
    tp_ht_thr = words[7][31:0];
    at = 8;
    weights = new();
    for (int cls = 0; cls < CLASSES; cls++) begin
      weights.bias[cls] = sign_extend(words[at][31:0], BIAS_BITS);
      pass_thr[cls] = sign_extend(words[at+1][31:0], SCORE_BITS);
      shift[cls] = int'(words[at+2][3:0]);
      at += 3;
      for (int t = 0; t < trees; t++) begin
        for (int n = 0; n < (1 << depth) - 1; n++) weights.node[cls][t][n] = words[at++][14:0];
        for (int j = 0; j < (1 << depth); j++)
        weights.leaf[cls][t][j] = sign_extend(words[at++][31:0], LEAF_BITS);
      end
    end
    return 1;
  endfunction

  function bit [8:0] result(bit [59:0] payload[WORDS], int k);
    int unsigned x[NUM_FEATURES];
    int cls = k < JETS ? CLASS_JET : CLASS_EG;
    if (!candidate_valid(payload[k], k)) return '0;
    candidate_features(payload, k, x);
    return result_field(weights.score(cls, x, trees, depth), pass_thr[cls], shift[cls]);
  endfunction

  // the trainer's own results for some frames, against the scoring here
  function void cross_check(string path);
    bit [63:0] words[FRAME_CHECK_WORDS];
    int frames;
    int passes = 0;
    foreach (words[i]) words[i] = '1;
    $readmemh(path, words);
    frames = int'(words[1]);
    if (words[0] != 64'(FRAMES_MAGIC) || frames < 1 || 2 + frames * 2 * WORDS > FRAME_CHECK_WORDS) begin
      check(0, $sformatf("no trainer frames at %s", path));
      return;
    end
    for (int i = 0; i < frames; i++) begin
      bit [59:0] payload[WORDS];
      int base = 2 + i * 2 * WORDS;
      foreach (payload[w]) payload[w] = words[base+w][59:0];
      for (int k = 0; k < WORDS; k++) begin
        bit [8:0] expected = words[base+WORDS+k][8:0];
        bit [8:0] actual = result(payload, k);
        check(actual == expected, $sformatf(
              "trainer frame %0d candidate %0d: bench scores %03h, trainer %03h",
              i,
              k,
              actual,
              expected
              ));
        if (expected[8]) passes++;
      end
    end
    check(passes > 0, $sformatf("trainer frames at %s pass no candidate", path));
  endfunction
endclass
