// feature values at 0, powers of two, their neighbours and full scale, split at the expected codes
class wv_bdt_test_features extends wv_bdt_directed_test;

  typedef longint value_list_t[$];

  value_list_t j_values;
  value_list_t g_values;
  value_list_t f3_values;
  value_list_t et_values;
  value_list_t ht_values;

  // quantities by class, owner -1 for a region sum
  int quantity_feature[CLASSES][$];
  int quantity_weight[CLASSES][$];
  int quantity_owner[CLASSES][$];
  bit [11:0] quantity_code[CLASSES][$];

  // a forest too small for every quantity rotates them over its slots, each weighing 1
  int slot_quantity[CLASSES][$];
  int insensitive;

  function new();
    super.new("features");
    max_cycles = 100000;
  endfunction

  function value_list_t boundary_values(int width);
    value_list_t values;
    bit seen[longint];
    longint full = (64'sd1 << width) - 1;
    for (int k = 0; k <= width; k++) begin
      longint near[4];
      near = '{0, (64'sd1 << k) - 1, 64'sd1 << k, (64'sd1 << k) + 1};
      foreach (near[i]) begin
        if (near[i] > full || seen.exists(near[i])) continue;
        seen[near[i]] = 1;
        values.push_back(near[i]);
      end
    end
    return values;
  endfunction

  // float code by exponent ranges, apart from the reference model's
  function bit [11:0] own_code(longint x);
    int exponent;
    if (x < 512) return 12'(x);
    for (exponent = 2; exponent < 15; exponent++) if (x < (64'sd1 << (exponent + 8))) break;
    return 12'(exponent * 256 + x / (64'sd1 << (exponent - 1)) - 256);
  endfunction

  function bit [11:0] own_fraction(longint g, longint f3);
    longint ratio;
    if (g == 0) return 0;
    ratio = 256 * f3 / g;
    return 12'(ratio > 255 ? 255 : ratio);
  endfunction

  function void add_quantity(int c, int feature, int weight, int owner);
    quantity_feature[c].push_back(feature);
    quantity_weight[c].push_back(weight);
    quantity_owner[c].push_back(owner);
    quantity_code[c].push_back(0);
  endfunction

  // a slot is two trees at depth 1, else levels 0 and 1 of a tree, and from depth 4 on also
  // levels 2 and 3
  function int capacity();
    if (env.depth == 1) return env.trees / 2;
    return env.depth >= 4 ? 2 * env.trees : env.trees;
  endfunction

  function void assign_slots(int c, int frame_index);
    int total = quantity_feature[c].size();
    slot_quantity[c].delete();
    for (int k = 0; k < capacity(); k++) begin
      if (total <= capacity()) slot_quantity[c].push_back(k < total ? k : -1);
      else slot_quantity[c].push_back((frame_index * capacity() + k) % total);
    end
  endfunction

  function int slot_of(int c, int k);
    return k < capacity() ? slot_quantity[c][k] : -1;
  endfunction

  function int slot_weight(int c, int k);
    int q = slot_of(c, k);
    if (q < 0) return 0;
    return quantity_feature[c].size() <= capacity() ? quantity_weight[c][q] : 1;
  endfunction

  function bit [11:0] above(bit [11:0] code);
    return code == 12'hFFF ? code : code + 1;
  endfunction

  // levels 0 and 1 split quantity A at its code + 1 and then, below that, at its code, so the path
  // ends below, at or above the code. Levels 2 and 3 do the same for quantity B on each of those
  // paths, and every other node goes right.
  function void tree_nodes(int c, int t);
    int a = env.depth == 1 ? slot_of(c, t / 2) : slot_of(c, t);
    int b = env.depth >= 4 ? slot_of(c, env.trees + t) : -1;
    for (int n = 0; n < wanted.nodes(); n++) begin
      int level = node_level(n);
      int i = n - ((1 << level) - 1);
      bit [2:0] feature = 3'd0;
      bit [11:0] threshold = 12'h000;
      if (a >= 0 && level == 0) begin
        feature = 3'(quantity_feature[c][a]);
        threshold = env.depth == 1 && t % 2 == 1 ? quantity_code[c][a] : above(quantity_code[c][a]);
      end
      if (a >= 0 && level == 1 && i == 0) begin
        feature   = 3'(quantity_feature[c][a]);
        threshold = quantity_code[c][a];
      end
      if (b >= 0 && level == 2 && i inside {0, 1, 3}) begin
        feature   = 3'(quantity_feature[c][b]);
        threshold = above(quantity_code[c][b]);
      end
      if (b >= 0 && level == 3 && i inside {0, 2, 6}) begin
        feature   = 3'(quantity_feature[c][b]);
        threshold = quantity_code[c][b];
      end
      stage_node(c, t, n, feature, threshold);
    end
  endfunction

  // below 0, at 1, above 2, times the weight
  function void tree_leaves(int c, int t);
    for (int j = 0; j < wanted.leaves(); j++) begin
      int value = 0;
      bit [7:0] path = 8'(j << (8 - env.depth));
      if (env.depth == 1) begin
        value = slot_weight(c, t / 2) * path[7];
      end else begin
        value += slot_weight(c, t) * (path[7] ? 2 : path[6] ? 1 : 0);
        if (env.depth >= 4)
          value += slot_weight(c, env.trees + t) * (path[5] ? 2 : path[4] ? 1 : 0);
      end
      stage_leaf(c, t, j, 12'(value));
    end
  endfunction

  function wv_bdt_frame frame_for(int i);
    wv_bdt_frame frame = env.stim.random_frame();
    longint region = et_values[i%et_values.size()];
    longint em = et_values[et_values.size()-1-i%et_values.size()];
    longint ht = ht_values[i%ht_values.size()];
    for (int k = 0; k < JETS; k++) begin
      frame.data[k][20:0] = 21'(j_values[(JETS*i+k)%j_values.size()]);
      frame.data[k][30]   = 1'b1;
    end
    for (int k = 0; k < JETS; k++) begin
      longint index = JETS * i + k;
      longint g = g_values[index%g_values.size()];
      longint f3 = f3_values[f3_values.size()-1-index%f3_values.size()];
      // EM fraction steps
      if (i % 3 == 2) begin
        int steps[8];
        steps = '{1, 2, 127, 128, 254, 255, 256, 64};
        g = env.rng.range(1, 'hF_FFFF);
        f3 = (longint'(steps[k]) * g + 255) / 256 - (k % 2);
      end
      frame.data[JETS+k][19:0] = 20'(g);
      frame.data[JETS+k][39:20] = 20'(f3);
      frame.data[JETS+k][50] = 1'b1;
    end
    frame.set_sums(23'(region), 23'(em), 26'(ht));
    frame.seal();
    return frame;
  endfunction

  // own codes, checked against the reference model
  function void frame_codes(wv_bdt_frame frame);
    longint region = frame.data[0][54:32];
    longint em = frame.data[1][54:32];
    longint ht = frame.data[2][57:32];
    for (int p = 0; p < WORDS; p++) begin
      wv_bdt_features_t x = candidate_features(p, frame.payload(p), 23'(region), 23'(em), 26'(ht));
      bit [11:0] own[FEATURES];
      own[0] = p < JETS ? own_code(frame.data[p][20:0]) : own_code(frame.data[p][19:0]);
      own[1] = p < JETS ? x[1] : own_code(frame.data[p][39:20]);
      own[2] = p < JETS ? x[2] : own_fraction(frame.data[p][19:0], frame.data[p][39:20]);
      own[3] = x[3];
      own[4] = x[4];
      own[5] = p < JETS ? own_code(region) : x[5];
      own[6] = p < JETS ? own_code(em) : own_code(region);
      own[7] = own_code(ht >> 3);
      foreach (own[i]) begin
        check(own[i] == x[i], $sformatf(
              "bench: candidate %0d feature %0d is %03h in the reference model, %03h by the float code rule",
              p,
              i,
              x[i],
              own[i]
              ));
      end
      if (p < JETS) begin
        quantity_code[0][p] = own[0];
        quantity_code[0][JETS] = own[5];
        quantity_code[0][JETS+1] = own[6];
        quantity_code[0][JETS+2] = own[7];
      end else begin
        quantity_code[1][p-JETS] = own[0];
        quantity_code[1][p] = own[1];
        quantity_code[1][p+JETS] = own[2];
        quantity_code[1][3*JETS] = own[6];
        quantity_code[1][3*JETS+1] = own[7];
      end
    end
  endfunction

  // a code one step off must change the result
  function void check_sensitive(wv_bdt_frame frame);
    for (int p = 0; p < WORDS; p++) begin
      int c = p / JETS;
      wv_bdt_features_t x = candidate_features(
          p, frame.payload(p), frame.data[0][54:32], frame.data[1][54:32], frame.data[2][57:32]
      );
      bit [8:0] result = result_of(wanted.score(c, x), 0, 0);
      for (int k = 0; k < capacity(); k++) begin
        int q = slot_of(c, k);
        int feature;
        if (q < 0 || (quantity_owner[c][q] >= 0 && quantity_owner[c][q] != p % JETS)) continue;
        feature = quantity_feature[c][q];
        for (int step = -1; step <= 1; step += 2) begin
          wv_bdt_features_t moved = x;
          if (int'(x[feature]) + step < 0 || int'(x[feature]) + step > 'hFFF) continue;
          moved[feature] = 12'(int'(x[feature]) + step);
          if (result_of(wanted.score(c, moved), 0, 0) == result) insensitive++;
        end
      end
    end
  endfunction

  virtual task body();
    wv_bdt_apb_result_t result;
    int frames;
    j_values = boundary_values(21);
    g_values = boundary_values(20);
    f3_values = boundary_values(20);
    et_values = boundary_values(23);
    ht_values = boundary_values(26);
    frames = ht_values.size();
    insensitive = 0;

    for (int k = 0; k < JETS; k++) add_quantity(0, 0, 1, k);
    add_quantity(0, 5, 2, -1);
    add_quantity(0, 6, 3, -1);
    add_quantity(0, 7, 4, -1);
    for (int k = 0; k < JETS; k++) add_quantity(1, 0, 1, k);
    for (int k = 0; k < JETS; k++) add_quantity(1, 1, 2, k);
    for (int k = 0; k < JETS; k++) add_quantity(1, 2, 3, k);
    add_quantity(1, 6, 1, -1);
    add_quantity(1, 7, 2, -1);
    if (capacity() == 0)
      note("features: a single tree of depth 1 cannot split a code from both sides");

    env.set_scoring(0, 0, 0, 0);
    wanted = new(env.trees, env.depth);
    for (int c = 0; c < CLASSES; c++) begin
      int total = 0;
      assign_slots(c, 0);
      for (int k = 0; k < capacity(); k++) total += slot_weight(c, k);
      wanted.set_bias(c, 16'(-total));
      staged_addr.push_back(bias_address(c));
      staged_data.push_back({16'h0, wanted.bias[c]});
      for (int t = 0; t < env.trees; t++) tree_leaves(c, t);
    end

    for (int i = 0; i < frames; i++) begin
      wv_bdt_frame frame = frame_for(i);
      frame_codes(frame);
      for (int c = 0; c < CLASSES; c++) begin
        assign_slots(c, i);
        for (int t = 0; t < env.trees; t++) tree_nodes(c, t);
      end
      check_sensitive(frame);
      write_staged();
      env.commit(result);
      void'(push_frame_at(lane_free() + 1, frame));
    end

    env.drain();
    env.check_counters();
    check(insensitive == 0, $sformatf(
          "features: %0d code steps leave a result unchanged", insensitive));
    check(env.model.stat("scored") == frames, $sformatf(
          "features: %0d of %0d frames scored", env.model.stat("scored"), frames));
  endtask

endclass

initial begin
  static wv_bdt_test_features test = new();
  tests.push_back(test);
end
