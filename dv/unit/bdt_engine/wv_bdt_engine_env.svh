// stimulus, store copies and the reference of one chain of engine and score unit
class wv_bdt_engine_env;

  typedef enum int {
    FEATURES_RANDOM,
    FEATURES_COVER,
    FEATURES_EDGE,
    FEATURES_DIAL
  } feature_mode_e;

  typedef enum int {
    CFG_RANDOM,
    CFG_NEAR,
    CFG_FIXED
  } cfg_mode_e;

  string chain;
  int trees;
  int depth;
  int node_count;
  int leaf_count;
  // feature values that lead to one leaf of a binary search tree
  int leaf_span;
  int total_max;
  int total_min;
  int result_age;

  wv_bdt_random random;
  longint cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned reported;

  // stimulus, and the model and configuration on the ports
  wv_bdt_slot plan[$];
  wv_bdt_model active;
  bit repack[MAX_TREE_DEPTH+2];
  score_cfg_t port_cfg;
  wv_bdt_model planned;
  wv_bdt_copy copies[$];
  score_cfg_t loads[longint];
  longint last_change;

  // reference state
  score_cfg_t shadow;
  wv_bdt_flight flights[$];

  // frame settings of the tests
  int valid_percent;
  int first_valid_percent;
  feature_mode_e feature_mode;
  cfg_mode_e cfg_mode;
  bit interleaved;
  int fixed_shift[NUM_CLASSES];
  int fixed_thr[NUM_CLASSES];
  int near_offset_low;
  int near_offset_high;
  int dial_wide_percent;

  // coverage
  int unsigned node_hits[NUM_CLASSES][MAX_TREES][MAX_NODES];
  int unsigned leaf_hits[NUM_CLASSES][MAX_TREES][MAX_LEAVES];
  bit leaf_planned[NUM_CLASSES][MAX_TREES][MAX_LEAVES];
  int unsigned leaves_left[NUM_CLASSES];

  // scenario counts
  int unsigned seen_mid_equal;
  int unsigned seen_mid_below;
  int unsigned seen_zero_threshold;
  int unsigned seen_zero_both;
  int unsigned seen_top_equal;
  int unsigned seen_top_below;
  int unsigned feature_uses[NUM_FEATURES];
  int unsigned seen_high_sat[SHIFT_COUNT];
  int unsigned seen_high_edge[SHIFT_COUNT];
  int unsigned seen_low_sat[SHIFT_COUNT];
  int unsigned seen_low_edge[SHIFT_COUNT];
  int unsigned seen_inside[SHIFT_COUNT];
  int unsigned seen_max_by_shift[SHIFT_COUNT];
  int unsigned seen_min_by_shift[SHIFT_COUNT];
  int unsigned pass_equal[2];
  int unsigned pass_above[2];
  int unsigned pass_below[2];
  int unsigned pass_lowest_thr;
  int unsigned pass_highest_thr;
  int unsigned unshadowed_differs;
  int unsigned invalid_first_loads;
  int unsigned close_loads;
  int unsigned class_switches;
  int unsigned killed_valid;
  int unsigned reset_zero_cfg;
  int unsigned early_sensitive[MAX_TREE_DEPTH+2];
  int unsigned late_sensitive[MAX_TREE_DEPTH+2];
  int unsigned results_checked;
  int unsigned results_passed;
  longint last_load;
  bit after_reset;

  function void fail(string text);
    errors++;
    if (reported < 40) begin
      reported++;
      $error("%s chain cycle %0d: %s", chain, cycle, text);
    end
  endfunction

  // a scenario that the test is named for must have happened
  function void expect_seen(string what, int unsigned count, int unsigned wanted);
    checks++;
    if (count < wanted)
      fail($sformatf("scenario not reached: %s %0d times, wanted at least %0d", what, count, wanted
           ));
  endfunction

  function string tag_text(tag_t tag);
    return $sformatf(
        "(in_frame %b first %b valid %b eg %b position %0d)",
        tag.in_frame,
        tag.first,
        tag.valid,
        tag.eg,
        tag.position
    );
  endfunction

  function string result_text(result_t result);
    return $sformatf("(pass %b score %0d)", result.pass, signed_field(result.score, OUT_SCORE_W));
  endfunction

  // part 0 to D - 1 is a node level, D the leaves, D + 1 the biases and -1 everything
  function void copy_part(wv_bdt_model source, int part);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (part < 0 || part == depth + 1) active.bias[cls] = source.bias[cls];
      for (int tree = 0; tree < trees; tree++) begin
        if (part < 0 || part < depth) begin
          for (int level = 0; level < depth; level++) begin
            if (part >= 0 && level != part) continue;
            for (int index = 0; index < (1 << level); index++) begin
              int node = heap_node(level, index);
              active.feature[cls][tree][node]   = source.feature[cls][tree][node];
              active.threshold[cls][tree][node] = source.threshold[cls][tree][node];
            end
          end
        end
        if (part < 0 || part == depth)
          for (int leaf = 0; leaf < leaf_count; leaf++) begin
            active.leaf[cls][tree][leaf] = source.leaf[cls][tree][leaf];
          end
      end
    end
    for (int other = 0; other <= depth + 1; other++) begin
      if (part < 0 || part == other) repack[other] = 1'b1;
    end
  endfunction

  // the store copies level l for a frame at the end of the cycle before its first
  // candidate reads that level
  function void schedule_copies(wv_bdt_slot slot);
    if (slot.at_once) begin
      wv_bdt_copy copy = new(cycle, -1, slot.model);
      copies.push_back(copy);
    end else begin
      for (int part = 0; part <= depth + 1; part++) begin
        wv_bdt_copy copy = new(cycle + part, part, slot.model);
        copies.push_back(copy);
      end
    end
  endfunction

  function void apply_copies();
    for (int i = 0; i < copies.size(); i++) begin
      if (copies[i].cycle == cycle) begin
        copy_part(copies[i].source, copies[i].part);
        copies.delete(i);
        i--;
      end
    end
  endfunction

  function score_cfg_t random_cfg();
    score_cfg_t cfg;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      cfg.pass_thr[cls] = SCORE_W'(random.range(total_min - 2, total_max + 2));
      cfg.shift[cls] = SHIFT_W'(random.below(SHIFT_COUNT));
    end
    return cfg;
  endfunction

  // reference, one cycle at a time, reading the ports as driven

  function void note_threshold(int unsigned value, int unsigned threshold);
    if (threshold == 0) begin
      seen_zero_threshold++;
      if (value == 0) seen_zero_both++;
    end else if (threshold == THRESHOLD_MAX) begin
      if (value == THRESHOLD_MAX) seen_top_equal++;
      else if (value == THRESHOLD_MAX - 1) seen_top_below++;
    end else begin
      if (value == threshold) seen_mid_equal++;
      else if (value + 1 == threshold) seen_mid_below++;
    end
  endfunction

  function void note_score(int total, score_cfg_t cfg, int cls);
    int shift = int'(cfg.shift[cls]);
    int shifted = floor_shift(total, shift);
    int thr = signed_field(cfg.pass_thr[cls], SCORE_W);
    int negative = thr < 0 ? 1 : 0;
    if (shifted > OUT_MAX) seen_high_sat[shift]++;
    else if (shifted == OUT_MAX) seen_high_edge[shift]++;
    else if (shifted < OUT_MIN) seen_low_sat[shift]++;
    else if (shifted == OUT_MIN) seen_low_edge[shift]++;
    else seen_inside[shift]++;
    if (total == total_max) seen_max_by_shift[shift]++;
    if (total == total_min) seen_min_by_shift[shift]++;
    if (total == thr) pass_equal[negative]++;
    if (total == thr + 1) pass_above[negative]++;
    if (total == thr - 1) pass_below[negative]++;
    if (thr == SCORE_MIN) pass_lowest_thr++;
    if (thr == SCORE_MAX) pass_highest_thr++;
  endfunction

  function void step_model(wv_bdt_slot slot, bit taken);
    if (taken) begin
      wv_bdt_flight flight = new();
      flight.tag = slot.tag;
      flight.values = slot.values;
      flight.cycle = cycle;
      flight.total = 0;
      flight.result = '0;
      foreach (flight.index[tree]) flight.index[tree] = 0;
      if (flights.size() > 0) begin
        wv_bdt_flight previous = flights[$];
        if (previous.cycle == cycle - 1 && previous.tag.valid && flight.tag.valid
            && previous.tag.eg != flight.tag.eg)
          class_switches++;
      end
      flights.push_back(flight);
    end

    foreach (flights[i]) begin
      wv_bdt_flight flight = flights[i];
      int age = int'(cycle - flight.cycle);
      int cls = int'(flight.tag.eg);
      bit counted = flight.tag.valid;
      if (age < depth) begin
        for (int tree = 0; tree < trees; tree++) begin
          int node = heap_node(age, flight.index[tree]);
          int feature = int'(FEATURE_INDEX_W'(active.feature[cls][tree][node]));
          int unsigned threshold = int'(THRESHOLD_W'(active.threshold[cls][tree][node]));
          int unsigned value = flight.values[feature];
          bit right = goes_right(value, threshold);
          if (counted) begin
            node_hits[cls][tree][node]++;
            feature_uses[feature]++;
            note_threshold(value, threshold);
          end
          flight.index[tree] = 2 * flight.index[tree] + int'(right);
        end
      end else if (age == depth) begin
        flight.total = 0;
        for (int tree = 0; tree < trees; tree++) begin
          flight.total += signed_field(LEAF_W'(active.leaf[cls][tree][flight.index[tree]]), LEAF_W);
          if (counted) leaf_hits[cls][tree][flight.index[tree]]++;
        end
      end else if (age == depth + 1) begin
        flight.total += signed_field(BIAS_W'(active.bias[cls]), BIAS_W);
        if (flight.total < SCORE_MIN || flight.total > SCORE_MAX)
          fail($sformatf("bench: score %0d does not fit %0d bits", flight.total, SCORE_W));
      end else if (age == depth + 2) begin
        if (flight.tag.valid) begin
          flight.result = result_of(flight.total, shadow.pass_thr[cls], shadow.shift[cls]);
          note_score(flight.total, shadow, cls);
          if (flight.result != result_of(flight.total, port_cfg.pass_thr[cls], port_cfg.shift[cls]))
            unshadowed_differs++;
          if (after_reset) reset_zero_cfg++;
        end else begin
          flight.result = '0;
        end
      end
    end

    // the shadow takes the configuration in the cycle of a first tag in stage 7 + D
    foreach (flights[i]) begin
      if (int'(cycle - flights[i].cycle) == depth + 1 && flights[i].tag.in_frame
          && flights[i].tag.first) begin
        shadow = port_cfg;
        after_reset = 1'b0;
        if (!flights[i].tag.valid) invalid_first_loads++;
        if (cycle - last_load <= depth + 2) close_loads++;
        last_load = cycle;
      end
    end
  endfunction

  function wv_bdt_flight flight_at(longint presented);
    foreach (flights[i]) if (flights[i].cycle == presented) return flights[i];
    return null;
  endfunction

  function void check_idle_tag(string where, tag_t tag);
    checks++;
    if (tag.in_frame !== 1'b0 || tag.first !== 1'b0 || tag.valid !== 1'b0)
      fail($sformatf("%s tag %s, expected no candidate", where, tag_text(tag)));
  endfunction

  // the outputs of the two units in the current cycle, as sampled
  function void check_outputs(tag_t engine_tag, path_t path, tag_t score_tag, result_t result);
    wv_bdt_flight at_leaf = flight_at(cycle - depth);
    wv_bdt_flight at_result = flight_at(cycle - result_age);

    // engine
    if (at_leaf == null) begin
      check_idle_tag("engine", engine_tag);
    end else begin
      checks++;
      if (engine_tag !== at_leaf.tag)
        fail($sformatf("engine tag %s, expected %s", tag_text(engine_tag), tag_text(at_leaf.tag)));
      if (at_leaf.tag.valid) begin
        for (int tree = 0; tree < trees; tree++) begin
          checks++;
          if (path[tree] !== MAX_TREE_DEPTH'(at_leaf.index[tree]))
            fail($sformatf(
                 "class %0d tree %0d: leaf %0d, expected %0d (candidate of cycle %0d)",
                 at_leaf.tag.eg,
                 tree,
                 path[tree],
                 at_leaf.index[tree],
                 at_leaf.cycle
                 ));
        end
      end
    end

    // score unit
    if (at_result == null) begin
      check_idle_tag("score", score_tag);
      checks++;
      if (result !== '0) fail($sformatf("result %h without a candidate, expected zero", result));
    end else begin
      checks++;
      if (score_tag !== at_result.tag)
        fail($sformatf("score tag %s, expected %s", tag_text(score_tag), tag_text(at_result.tag)));
      checks++;
      results_checked++;
      if (at_result.result.pass) results_passed++;
      if (result !== at_result.result)
        fail($sformatf(
             "class %0d result %s, expected %s for score %0d (candidate of cycle %0d, valid %b)",
             at_result.tag.eg,
             result_text(
                 result
             ),
             result_text(
                 at_result.result
             ),
             at_result.total,
             at_result.cycle,
             at_result.tag.valid
             ));
    end

    while (flights.size() > 0 && flights[0].cycle <= cycle - result_age) void'(flights.pop_front());
  endfunction

  // a cycle that presents a slot: the store copies due, then the configuration on the port
  function void begin_slot(wv_bdt_slot slot);
    if (slot.model != null) schedule_copies(slot);
    apply_copies();
    if (slot.tag.in_frame && slot.tag.first && slot.has_cfg) loads[cycle+depth+1] = slot.cfg;
    if (loads.exists(cycle)) begin
      port_cfg = loads[cycle];
      loads.delete(cycle);
    end else begin
      port_cfg = random_cfg();
    end
  endfunction

  // a cycle in reset: every candidate in the two units is lost, and the shadow is cleared
  function void begin_reset();
    foreach (flights[i]) if (flights[i].tag.valid) killed_valid++;
    flights.delete();
    shadow = '0;
    after_reset = 1'b1;
    apply_copies();
    port_cfg = random_cfg();
  endfunction

  // stimulus

  function feature_t edge_value();
    case (random.below(
        10
    ))
      0: return feature_t'(0);
      1: return feature_t'(1);
      2: return feature_t'(2);
      3: return feature_t'(FEATURE_MAX / 2 - 1);
      4: return feature_t'(FEATURE_MAX / 2);
      5: return feature_t'(FEATURE_MAX / 2 + 1);
      6: return feature_t'(FEATURE_MAX / 2 + 2);
      7: return feature_t'(FEATURE_MAX - 2);
      8: return feature_t'(FEATURE_MAX - 1);
      default: return feature_t'(FEATURE_MAX);
    endcase
  endfunction

  function features_t random_features();
    features_t values;
    for (int feature = 0; feature < NUM_FEATURES; feature++) begin
      values[feature] = random.chance(25) ? edge_value() :
          feature_t'(random.below(FEATURE_MAX + 1));
    end
    return values;
  endfunction

  function int pick_in(int low, int high);
    case (random.below(
        4
    ))
      0: return low;
      1: return high;
      default: return random.range(low, high);
    endcase
  endfunction

  // narrow the feature intervals to the path of one leaf, false when they become empty
  function bit narrow_to_leaf(int cls, int tree, int leaf, ref int low[NUM_FEATURES],
                              ref int high[NUM_FEATURES]);
    int index = 0;
    for (int level = 0; level < depth; level++) begin
      int node = heap_node(level, index);
      int feature = int'(planned.feature[cls][tree][node]);
      int threshold = int'(planned.threshold[cls][tree][node]);
      bit right = 1'((leaf >> (depth - 1 - level)) & 1);
      if (right) low[feature] = low[feature] > threshold ? low[feature] : threshold;
      else high[feature] = high[feature] < threshold - 1 ? high[feature] : threshold - 1;
      if (low[feature] > high[feature]) return 1'b0;
      index = 2 * index + int'(right);
    end
    return 1'b1;
  endfunction

  // steer the candidate to leaves not yet planned, in as many trees as the features allow
  function features_t cover_features(int cls);
    features_t values;
    int low[NUM_FEATURES];
    int high[NUM_FEATURES];
    int start = random.below(trees);
    foreach (low[feature]) begin
      low[feature]  = 0;
      high[feature] = FEATURE_MAX;
    end
    for (int step = 0; step < trees; step++) begin
      int tree = (start + step) % trees;
      int open_leaves[$];
      int try_low[NUM_FEATURES];
      int try_high[NUM_FEATURES];
      int leaf;
      for (int candidate_leaf = 0; candidate_leaf < leaf_count; candidate_leaf++) begin
        if (!leaf_planned[cls][tree][candidate_leaf]) open_leaves.push_back(candidate_leaf);
      end
      if (open_leaves.size() == 0) continue;
      leaf = open_leaves[random.below(open_leaves.size())];
      try_low = low;
      try_high = high;
      if (narrow_to_leaf(cls, tree, leaf, try_low, try_high)) begin
        low  = try_low;
        high = try_high;
      end
    end
    for (int feature = 0; feature < NUM_FEATURES; feature++) begin
      values[feature] = feature_t'(pick_in(low[feature], high[feature]));
    end
    return values;
  endfunction

  // set each feature that a walk meets first to its threshold or one either side
  function features_t edge_features(int cls);
    features_t values = random_features();
    bit fixed[NUM_FEATURES];
    foreach (fixed[feature]) fixed[feature] = 1'b0;
    repeat (2) begin
      int tree = random.below(trees);
      int index = 0;
      for (int level = 0; level < depth; level++) begin
        int node = heap_node(level, index);
        int feature = int'(planned.feature[cls][tree][node]);
        int threshold = int'(planned.threshold[cls][tree][node]);
        if (!fixed[feature]) begin
          values[feature] = feature_t'(clamp(threshold + random.range(-1, 1), 0, FEATURE_MAX));
          fixed[feature]  = 1'b1;
        end
        index = 2 * index + int'(goes_right(values[feature], threshold));
      end
    end
    return values;
  endfunction

  // dial forests: tree 0 adds j - V/2 through feature 0, and tree 1 adds j through feature 1
  function features_t dial_features();
    features_t values = random_features();
    int offset = random.range(-1, 1);
    int first_leaf = random.below(leaf_count);
    int second_leaf = 0;
    if (random.chance(dial_wide_percent)) offset = random.range(-leaf_count / 2, leaf_count / 2);
    if (trees >= 2) begin
      second_leaf = clamp(offset - (first_leaf - leaf_count / 2), 0, leaf_count - 1);
      first_leaf  = clamp(offset - second_leaf + leaf_count / 2, 0, leaf_count - 1);
    end else begin
      first_leaf = clamp(offset + leaf_count / 2, 0, leaf_count - 1);
    end
    values[0] = feature_t'(first_leaf * leaf_span + random.below(leaf_span));
    if (trees >= 2) values[1] = feature_t'(second_leaf * leaf_span + random.below(leaf_span));
    return values;
  endfunction

  function features_t make_features(int cls, bit valid);
    if (!valid) return random_features();
    case (feature_mode)
      FEATURES_COVER: return leaves_left[cls] > 0 ? cover_features(cls) : random_features();
      FEATURES_EDGE: return edge_features(cls);
      FEATURES_DIAL: return dial_features();
      default: return random_features();
    endcase
  endfunction

  function score_cfg_t make_cfg(wv_bdt_slot slots[$]);
    score_cfg_t cfg = random_cfg();
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      int totals[$];
      if (fixed_shift[cls] >= 0) cfg.shift[cls] = SHIFT_W'(fixed_shift[cls]);
      case (cfg_mode)
        CFG_FIXED: cfg.pass_thr[cls] = SCORE_W'(fixed_thr[cls]);
        CFG_NEAR: begin
          foreach (slots[i]) begin
            if (slots[i].tag.valid && int'(slots[i].tag.eg) == cls)
              totals.push_back(planned.score(cls, trees, depth, slots[i].values));
          end
          if (totals.size() > 0)
            cfg.pass_thr[cls] = SCORE_W'(totals[random.below(
                totals.size()
            )] + random.range(
                near_offset_low, near_offset_high
            ));
        end
        default:   ;
      endcase
    end
    return cfg;
  endfunction

  function void plan_leaf(int cls, int tree, int leaf);
    if (!leaf_planned[cls][tree][leaf]) begin
      leaf_planned[cls][tree][leaf] = 1'b1;
      leaves_left[cls]--;
    end
  endfunction

  function void clear_counts();
    seen_mid_equal = 0;
    seen_mid_below = 0;
    seen_zero_threshold = 0;
    seen_zero_both = 0;
    seen_top_equal = 0;
    seen_top_below = 0;
    foreach (feature_uses[feature]) feature_uses[feature] = 0;
    for (int shift = 0; shift < SHIFT_COUNT; shift++) begin
      seen_high_sat[shift] = 0;
      seen_high_edge[shift] = 0;
      seen_low_sat[shift] = 0;
      seen_low_edge[shift] = 0;
      seen_inside[shift] = 0;
      seen_max_by_shift[shift] = 0;
      seen_min_by_shift[shift] = 0;
    end
    for (int sign = 0; sign < 2; sign++) begin
      pass_equal[sign] = 0;
      pass_above[sign] = 0;
      pass_below[sign] = 0;
    end
    pass_lowest_thr = 0;
    pass_highest_thr = 0;
    unshadowed_differs = 0;
    invalid_first_loads = 0;
    close_loads = 0;
    class_switches = 0;
    killed_valid = 0;
    reset_zero_cfg = 0;
    foreach (early_sensitive[part]) begin
      early_sensitive[part] = 0;
      late_sensitive[part]  = 0;
    end
    results_checked = 0;
    results_passed  = 0;
  endfunction

  function void clear_coverage();
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      leaves_left[cls] = trees * leaf_count;
      for (int tree = 0; tree < trees; tree++) begin
        for (int node = 0; node < node_count; node++) node_hits[cls][tree][node] = 0;
        for (int leaf = 0; leaf < leaf_count; leaf++) begin
          leaf_hits[cls][tree][leaf] = 0;
          leaf_planned[cls][tree][leaf] = 1'b0;
        end
      end
    end
  endfunction

  // the decisions that an early or late copy would change, for the candidates on either
  // side of a model change
  function void note_change(wv_bdt_model old_model, wv_bdt_model new_model, wv_bdt_slot last,
                            wv_bdt_slot first);
    for (int side = 0; side < 2; side++) begin
      wv_bdt_slot slot = side == 0 ? last : first;
      wv_bdt_model walked = side == 0 ? old_model : new_model;
      wv_bdt_model other = side == 0 ? new_model : old_model;
      int cls;
      bit differs[MAX_TREE_DEPTH+2];
      if (slot == null || !slot.tag.valid) continue;
      cls = int'(slot.tag.eg);
      foreach (differs[part]) differs[part] = 1'b0;
      for (int tree = 0; tree < trees; tree++) begin
        int index = 0;
        for (int level = 0; level < depth; level++) begin
          int node = heap_node(level, index);
          bit right = goes_right(
              slot.values[walked.feature[cls][tree][node]], walked.threshold[cls][tree][node]
          );
          if (right != goes_right(
                  slot.values[other.feature[cls][tree][node]], other.threshold[cls][tree][node]
              ))
            differs[level] = 1'b1;
          index = 2 * index + int'(right);
        end
        if (walked.leaf[cls][tree][index] != other.leaf[cls][tree][index]) differs[depth] = 1'b1;
      end
      if (walked.bias[cls] != other.bias[cls]) differs[depth+1] = 1'b1;
      for (int part = 0; part <= depth + 1; part++) begin
        if (!differs[part]) continue;
        if (side == 0) early_sensitive[part]++;
        else late_sensitive[part]++;
      end
    end
  endfunction

  function void add_idle(int cycles);
    repeat (cycles) begin
      wv_bdt_slot slot = new();
      slot.tag = '0;
      slot.tag.position = POSITION_W'(random.below(FRAME_POSITIONS));
      slot.tag.eg = slot.tag.position[POSITION_W-1];
      slot.values = random_features();
      plan.push_back(slot);
    end
  endfunction

  function void add_reset(int cycles);
    wv_bdt_slot slot = new();
    slot.reset_cycles = cycles;
    plan.push_back(slot);
  endfunction

  // the pipeline must be empty before a copy at once
  function void add_quiet();
    add_idle(depth + 2);
  endfunction

  // a frame from its first position on; a model given goes with its first slot
  function void add_frame(int start, wv_bdt_model model = null, bit at_once = 1'b0,
                          bit with_first = 1'b1);
    wv_bdt_slot slots[$];
    wv_bdt_model old_model = planned;
    wv_bdt_slot last = null;
    if (plan.size() > 0 && plan[$].reset_cycles == 0) last = plan[$];
    if (model != null) planned = model;
    for (int step = start; step < FRAME_POSITIONS; step++) begin
      wv_bdt_slot slot = new();
      int position = interleaved ? (step % 2 == 0 ? step / 2 : EG_FIRST + step / 2) : step;
      int cls;
      slot.tag.in_frame = 1'b1;
      slot.tag.first = with_first && step == start;
      slot.tag.position = POSITION_W'(position);
      slot.tag.eg = slot.tag.position[POSITION_W-1];
      slot.tag.valid = random.chance(slot.tag.first ? first_valid_percent : valid_percent);
      cls = int'(slot.tag.eg);
      slot.values = make_features(cls, slot.tag.valid);
      if (slot.tag.valid)
        for (int tree = 0; tree < trees; tree++) begin
          plan_leaf(cls, tree, planned.walk(cls, tree, depth, slot.values));
        end
      slots.push_back(slot);
    end
    slots[0].model   = model;
    slots[0].at_once = at_once;
    if (model != null && !at_once) note_change(old_model, model, last, slots[0]);
    if (with_first) begin
      slots[0].has_cfg = 1'b1;
      slots[0].cfg = make_cfg(slots);
    end
    foreach (slots[i]) plan.push_back(slots[i]);
  endfunction

  function int random_start();
    return random.chance(75) ? 0 : random.below(FRAME_POSITIONS);
  endfunction

  // models

  function int random_leaf();
    case (random.below(
        10
    ))
      0: return LEAF_MIN;
      1: return LEAF_MAX;
      default: return random.range(LEAF_MIN, LEAF_MAX);
    endcase
  endfunction

  function int random_bias();
    case (random.below(
        10
    ))
      0: return BIAS_MIN;
      1: return BIAS_MAX;
      2: return 0;
      default: return random.range(BIAS_MIN, BIAS_MAX);
    endcase
  endfunction

  function void random_values(wv_bdt_model model, int cls);
    model.bias[cls] = random_bias();
    for (int tree = 0; tree < trees; tree++) begin
      for (int leaf = 0; leaf < leaf_count; leaf++) model.leaf[cls][tree][leaf] = random_leaf();
    end
  endfunction

  // every leaf can be reached: each split leaves values on both sides on its path
  function void build_reachable(wv_bdt_model model, int cls);
    for (int tree = 0; tree < trees; tree++) begin
      int low [MAX_NODES][NUM_FEATURES];
      int high[MAX_NODES][NUM_FEATURES];
      for (int node = 0; node < node_count; node++) begin
        int feature;
        int start;
        if (node == 0) begin
          for (int i = 0; i < NUM_FEATURES; i++) begin
            low[0][i]  = 0;
            high[0][i] = FEATURE_MAX;
          end
        end else begin
          int parent = (node - 1) / 2;
          int split = int'(model.feature[cls][tree][parent]);
          low[node]  = low[parent];
          high[node] = high[parent];
          if (node == 2 * parent + 1)
            high[node][split] = int'(model.threshold[cls][tree][parent]) - 1;
          else low[node][split] = int'(model.threshold[cls][tree][parent]);
        end
        start   = random.below(NUM_FEATURES);
        feature = -1;
        for (int step = 0; step < NUM_FEATURES && feature < 0; step++) begin
          int candidate = (start + step) % NUM_FEATURES;
          if (high[node][candidate] > low[node][candidate]) feature = candidate;
        end
        if (feature < 0) feature = start;
        model.feature[cls][tree][node] = feature;
        case (random.below(
            8
        ))
          0: model.threshold[cls][tree][node] = low[node][feature] + 1;
          1: model.threshold[cls][tree][node] = high[node][feature];
          default:
          model.threshold[cls][tree][node] =
              random.range(low[node][feature] + 1, high[node][feature]);
        endcase
      end
    end
    random_values(model, cls);
  endfunction

  function int random_threshold(int edge_percent);
    if (!random.chance(edge_percent)) return random.range(0, THRESHOLD_MAX);
    case (random.below(
        8
    ))
      0: return 0;
      1: return 1;
      2: return THRESHOLD_MAX / 2;
      3: return THRESHOLD_MAX / 2 + 1;
      4: return THRESHOLD_MAX - 1;
      default: return THRESHOLD_MAX;
    endcase
  endfunction

  function void build_random(wv_bdt_model model, int cls, int edge_percent);
    for (int tree = 0; tree < trees; tree++) begin
      for (int node = 0; node < node_count; node++) begin
        model.feature[cls][tree][node]   = random.below(NUM_FEATURES);
        model.threshold[cls][tree][node] = random_threshold(edge_percent);
      end
    end
    random_values(model, cls);
  endfunction

  function void build_flat(wv_bdt_model model, int cls, int leaf_value, int bias_value);
    build_random(model, cls, 20);
    model.bias[cls] = bias_value;
    for (int tree = 0; tree < trees; tree++) begin
      for (int leaf = 0; leaf < leaf_count; leaf++) model.leaf[cls][tree][leaf] = leaf_value;
    end
  endfunction

  // binary search trees: tree t reaches leaf j for feature t mod 8 in leaf span j; tree 0
  // and tree 1 add small offsets around the target, the other trees are flat
  function void build_dial(wv_bdt_model model, int cls, int target);
    int value[MAX_TREES+1];
    int low[MAX_TREES+1];
    int high[MAX_TREES+1];
    int residual;
    int start;
    for (int tree = 0; tree < trees; tree++) begin
      for (int level = 0; level < depth; level++) begin
        for (int index = 0; index < (1 << level); index++) begin
          int node = heap_node(level, index);
          model.feature[cls][tree][node]   = tree % NUM_FEATURES;
          model.threshold[cls][tree][node] = ((2 * index + 1) << (depth - 1 - level)) * leaf_span;
        end
      end
    end
    for (int part = 0; part <= trees; part++) begin
      low[part]  = LEAF_MIN;
      high[part] = LEAF_MAX;
    end
    low[0]  = LEAF_MIN + leaf_count / 2;
    high[0] = LEAF_MAX - leaf_count / 2 + 1;
    if (trees >= 2) high[1] = LEAF_MAX - leaf_count + 1;
    low[trees] = BIAS_MIN;
    high[trees] = BIAS_MAX;
    residual = target;
    for (int part = 0; part <= trees; part++) begin
      value[part] = random.range(low[part], high[part]);
      residual -= value[part];
    end
    start = random.below(trees + 1);
    for (int step = 0; step <= trees; step++) begin
      int part = (start + step) % (trees + 1);
      int change = clamp(residual, low[part] - value[part], high[part] - value[part]);
      value[part] += change;
      residual -= change;
    end
    model.bias[cls] = value[trees];
    for (int tree = 0; tree < trees; tree++) begin
      for (int leaf = 0; leaf < leaf_count; leaf++) begin
        if (tree == 0) model.leaf[cls][tree][leaf] = value[0] + leaf - leaf_count / 2;
        else if (tree == 1) model.leaf[cls][tree][leaf] = value[1] + leaf;
        else model.leaf[cls][tree][leaf] = value[tree];
      end
    end
  endfunction

  function wv_bdt_model reachable_model();
    wv_bdt_model model = new();
    build_reachable(model, 0);
    build_reachable(model, 1);
    return model;
  endfunction

  // a change that the store could make, one commit at most every D + 7 cycles
  function bit change_allowed();
    return longint'(plan.size()) - last_change >= depth + 7;
  endfunction

  function void mark_change();
    last_change = plan.size();
  endfunction

  function void report_coverage();
    int unsigned nodes_missed = 0;
    int unsigned leaves_missed = 0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int tree = 0; tree < trees; tree++) begin
        for (int node = 0; node < node_count; node++) begin
          if (node_hits[cls][tree][node] == 0) begin
            nodes_missed++;
            if (nodes_missed <= 5)
              fail($sformatf("class %0d tree %0d node %0d never reached", cls, tree, node));
          end
        end
        for (int leaf = 0; leaf < leaf_count; leaf++) begin
          if (leaf_hits[cls][tree][leaf] == 0) begin
            leaves_missed++;
            if (leaves_missed <= 5)
              fail($sformatf("class %0d tree %0d leaf %0d never reached", cls, tree, leaf));
          end
        end
      end
    end
    checks++;
    $display("%s chain: %0d of %0d nodes and %0d of %0d leaves reached", chain,
             NUM_CLASSES * trees * node_count - nodes_missed, NUM_CLASSES * trees * node_count,
             NUM_CLASSES * trees * leaf_count - leaves_missed, NUM_CLASSES * trees * leaf_count);
  endfunction

  function new(string name, int tree_count, int tree_depth, int unsigned seed, int index);
    chain = name;
    trees = tree_count;
    depth = tree_depth;
    node_count = (1 << depth) - 1;
    leaf_count = 1 << depth;
    leaf_span = (FEATURE_MAX + 1) >> depth;
    total_max = BIAS_MAX + trees * LEAF_MAX;
    total_min = BIAS_MIN + trees * LEAF_MIN;
    result_age = depth + 3;
    random = new(64'(seed) * 64'd1_000_003 + 64'(index));
    cycle = 0;
    errors = 0;
    checks = 0;
    reported = 0;
    last_change = -1000;
    last_load = -1000;
    after_reset = 1'b1;
    shadow = '0;
    port_cfg = '0;
    valid_percent = 85;
    first_valid_percent = 85;
    feature_mode = FEATURES_RANDOM;
    cfg_mode = CFG_RANDOM;
    interleaved = 1'b0;
    fixed_shift = '{-1, -1};
    fixed_thr = '{0, 0};
    near_offset_low = -1;
    near_offset_high = 1;
    dial_wide_percent = 10;
    clear_counts();
    clear_coverage();
    active  = reachable_model();
    planned = active.copy();
    foreach (repack[part]) repack[part] = 1'b1;
    add_reset(3);
  endfunction

  `include "wv_bdt_engine_tests.svh"

endclass
