// random forests in which every leaf can be reached, steered until every leaf was planned
function void plan_random();
  int frames = 0;
  feature_mode = FEATURES_COVER;
  cfg_mode = CFG_NEAR;
  near_offset_low = -2;
  near_offset_high = 2;
  clear_coverage();
  add_quiet();
  add_frame(0, reachable_model(), 1'b1);
  while ((leaves_left[0] > 0 || leaves_left[1] > 0 || frames < 40) && frames < 2000) begin
    add_frame(random_start());
    case (random.below(
        10
    ))
      0, 1, 2: add_idle(random.range(1, 3));
      3: add_idle(random.range(depth + 2, depth + 6));
      default: ;
    endcase
    frames++;
  end
endfunction

function void check_random();
  report_coverage();
endfunction

function void constant_thresholds(wv_bdt_model model, int cls, int threshold);
  build_random(model, cls, 0);
  for (int tree = 0; tree < trees; tree++) begin
    for (int node = 0; node < node_count; node++) model.threshold[cls][tree][node] = threshold;
  end
endfunction

// every threshold class against equal features, one model after the other
function void plan_thresholds();
  feature_mode = FEATURES_EDGE;
  cfg_mode = CFG_NEAR;
  valid_percent = 90;
  for (int phase = 0; phase < 8; phase++) begin
    wv_bdt_model model = new();
    case (phase)
      0: begin
        constant_thresholds(model, 0, 0);
        constant_thresholds(model, 1, THRESHOLD_MAX);
      end
      1: begin
        constant_thresholds(model, 0, THRESHOLD_MAX);
        constant_thresholds(model, 1, 0);
      end
      2: begin
        constant_thresholds(model, 0, 1);
        constant_thresholds(model, 1, THRESHOLD_MAX - 1);
      end
      default: begin
        build_random(model, 0, 60);
        build_random(model, 1, 60);
      end
    endcase
    // every candidate meets the root, so each feature index is decided on in some phase
    for (int cls = 0; cls < NUM_CLASSES; cls++) model.feature[cls][0][0] = phase;
    add_frame(0, model);
    repeat (11) add_frame(random_start());
  end
endfunction

function void check_thresholds();
  expect_seen("feature equal to a threshold between 1 and 0xFFE", seen_mid_equal, 10);
  expect_seen("feature one below a threshold between 1 and 0xFFE", seen_mid_below, 10);
  expect_seen("threshold 0", seen_zero_threshold, 10);
  expect_seen("threshold 0 against feature 0", seen_zero_both, 10);
  expect_seen("threshold 0xFFF against feature 0xFFF", seen_top_equal, 10);
  expect_seen("threshold 0xFFF against feature 0xFFE", seen_top_below, 10);
  for (int feature = 0; feature < NUM_FEATURES; feature++) begin
    expect_seen($sformatf("decision on feature %0d", feature), feature_uses[feature], 1);
  end
endfunction

// flat forests at the ends of the leaf and bias ranges, at every shift
function void plan_extremes();
  int leaf_values[7] = '{LEAF_MIN, LEAF_MAX, LEAF_MAX, LEAF_MIN, 0, LEAF_MAX, 1};
  int bias_values[7] = '{BIAS_MIN, BIAS_MAX, BIAS_MIN, BIAS_MAX, BIAS_MIN, 0, -1};
  cfg_mode = CFG_NEAR;
  valid_percent = 90;
  for (int combo = 0; combo < 8; combo++) begin
    for (int shift = 0; shift < SHIFT_COUNT; shift++) begin
      wv_bdt_model model = new();
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        int pick = (combo + cls) % 8;
        if (pick == 7) begin
          // leaves at both ends, so that the path picks the sign
          build_random(model, cls, 20);
          for (int tree = 0; tree < trees; tree++) begin
            for (int leaf = 0; leaf < leaf_count; leaf++) begin
              model.leaf[cls][tree][leaf] = random.chance(50) ? LEAF_MIN : LEAF_MAX;
            end
          end
          model.bias[cls] = random.chance(50) ? BIAS_MIN : BIAS_MAX;
        end else begin
          build_flat(model, cls, leaf_values[pick], bias_values[pick]);
        end
      end
      fixed_shift = '{shift, (shift + combo) % SHIFT_COUNT};
      if (shift % 5 == 4) begin
        cfg_mode  = CFG_FIXED;
        fixed_thr = shift % 2 == 0 ? '{SCORE_MIN, SCORE_MAX} : '{SCORE_MAX, SCORE_MIN};
      end else begin
        cfg_mode = CFG_NEAR;
      end
      add_frame(0, model);
    end
  end
  // the flat extremes once more, so that each class meets them at each shift
  for (int shift = 0; shift < SHIFT_COUNT; shift++) begin
    wv_bdt_model model = new();
    build_flat(model, 0, LEAF_MAX, BIAS_MAX);
    build_flat(model, 1, LEAF_MIN, BIAS_MIN);
    if (shift % 2 == 1) begin
      build_flat(model, 0, LEAF_MIN, BIAS_MIN);
      build_flat(model, 1, LEAF_MAX, BIAS_MAX);
    end
    fixed_shift = '{shift, shift};
    cfg_mode = CFG_NEAR;
    add_frame(0, model);
  end
endfunction

function void check_extremes();
  for (int shift = 0; shift < SHIFT_COUNT; shift++) begin
    expect_seen($sformatf("largest score at shift %0d", shift), seen_max_by_shift[shift], 1);
    expect_seen($sformatf("smallest score at shift %0d", shift), seen_min_by_shift[shift], 1);
  end
  expect_seen("pass threshold at its smallest value", pass_lowest_thr, 1);
  expect_seen("pass threshold at its largest value", pass_highest_thr, 1);
  expect_seen("score equal to a negative threshold", pass_equal[1], 1);
  expect_seen("score equal to a threshold of 0 or more", pass_equal[0], 1);
endfunction

// dial forests around the saturation bounds of every shift
function void plan_shift();
  int targets[$];
  feature_mode = FEATURES_DIAL;
  cfg_mode = CFG_NEAR;
  valid_percent = 95;
  dial_wide_percent = 15;
  for (int shift = 0; shift < SHIFT_COUNT; shift++) begin
    int step = 1 << shift;
    targets = {
      (OUT_MAX + 1) * step,
      (OUT_MAX + 1) * step - 1,
      OUT_MAX * step,
      OUT_MIN * step,
      OUT_MIN * step - 1,
      (OUT_MIN - 1) * step,
      0,
      -1,
      random.range(total_min, total_max),
      random.range(-step * 4, step * 4)
    };
    for (int i = 0; i < targets.size(); i += 2) begin
      wv_bdt_model model = new();
      build_dial(model, 0, clamp(targets[i], total_min, total_max));
      build_dial(model, 1, clamp(targets[i+1], total_min, total_max));
      fixed_shift = '{shift, shift};
      add_frame(0, model);
      // the same pair with the classes swapped
      model = new();
      build_dial(model, 0, clamp(targets[i+1], total_min, total_max));
      build_dial(model, 1, clamp(targets[i], total_min, total_max));
      add_frame(0, model);
    end
  end
endfunction

function void check_shift();
  // bounds that a dial forest reaches with its offsets of one
  for (int shift = 0; shift < SHIFT_COUNT; shift++) begin
    longint step = 64'sd1 << shift;
    longint dial_max = total_max - 2 * leaf_count;
    longint dial_min = total_min + 2 * leaf_count;
    if ((OUT_MAX + 1) * step <= dial_max)
      expect_seen($sformatf("saturation above at shift %0d", shift), seen_high_sat[shift], 1);
    if (OUT_MAX * step <= dial_max)
      expect_seen($sformatf("score 127 at shift %0d", shift), seen_high_edge[shift], 1);
    if (OUT_MIN * step - 1 >= dial_min)
      expect_seen($sformatf("saturation below at shift %0d", shift), seen_low_sat[shift], 1);
    if (OUT_MIN * step >= dial_min)
      expect_seen($sformatf("score -128 at shift %0d", shift), seen_low_edge[shift], 1);
    expect_seen($sformatf("score inside the range at shift %0d", shift), seen_inside[shift], 1);
  end
endfunction

// scores at, above and below positive and negative pass thresholds
function void plan_pass();
  feature_mode = FEATURES_DIAL;
  cfg_mode = CFG_NEAR;
  valid_percent = 95;
  dial_wide_percent = 5;
  near_offset_low = -1;
  near_offset_high = 1;
  for (int frame = 0; frame < 64; frame++) begin
    wv_bdt_model model = new();
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      int target;
      case (random.below(
          5
      ))
        0: target = random.range(-2, 2);
        1: target = random.range(total_min, -1);
        2: target = random.range(-300, -1);
        3: target = random.range(0, total_max);
        default:
        target = random.chance(50) ? total_min + 2 * leaf_count : total_max - 2 * leaf_count;
      endcase
      build_dial(model, cls, target);
    end
    if (frame % 8 == 7) begin
      cfg_mode  = CFG_FIXED;
      fixed_thr = frame % 16 == 7 ? '{SCORE_MIN, SCORE_MAX} : '{SCORE_MAX, SCORE_MIN};
    end else begin
      cfg_mode = CFG_NEAR;
    end
    add_frame(random.chance(85) ? 0 : random.below(8), model);
  end
endfunction

function void check_pass();
  expect_seen("score equal to a threshold of 0 or more", pass_equal[0], 3);
  expect_seen("score one above a threshold of 0 or more", pass_above[0], 3);
  expect_seen("score one below a threshold of 0 or more", pass_below[0], 3);
  expect_seen("score equal to a negative threshold", pass_equal[1], 3);
  expect_seen("score one above a negative threshold", pass_above[1], 3);
  expect_seen("score one below a negative threshold", pass_below[1], 3);
  expect_seen("pass threshold at its smallest value", pass_lowest_thr, 1);
  expect_seen("pass threshold at its largest value", pass_highest_thr, 1);
  expect_seen("passing result", results_passed, 1);
endfunction

// jets and e/gamma candidates alternate every cycle, each class with its own forest
function void plan_interleave();
  interleaved = 1'b1;
  cfg_mode = CFG_NEAR;
  near_offset_low = -200;
  near_offset_high = 200;
  valid_percent = 90;
  for (int frame = 0; frame < 64; frame++) begin
    if (frame % 4 == 0 && change_allowed()) begin
      mark_change();
      add_frame(random.chance(85) ? 0 : random.below(FRAME_POSITIONS), reachable_model());
    end else begin
      add_frame(random.chance(85) ? 0 : random.below(FRAME_POSITIONS));
    end
    if (random.chance(15)) add_idle(random.range(1, 3));
  end
endfunction

function void check_interleave();
  expect_seen("consecutive valid candidates of different classes", class_switches, 100);
endfunction

// a new model with most frames, copied level by level as its first candidate reaches them
function void plan_model_change();
  valid_percent = 92;
  first_valid_percent = 100;
  cfg_mode = CFG_NEAR;
  for (int frame = 0; frame < 96; frame++) begin
    if (frame % 16 == 15) begin
      add_quiet();
      add_frame(random_start(), reachable_model(), 1'b1);
      mark_change();
    end else if (change_allowed() && random.chance(80)) begin
      wv_bdt_model model = planned.copy();
      wv_bdt_model fresh = reachable_model();
      case (random.below(
          4
      ))
        0: model.take_class(fresh, 0);
        1: model.take_class(fresh, 1);
        default: model = fresh;
      endcase
      mark_change();
      add_frame(random.chance(80) ? 0 : random.below(FRAME_POSITIONS - depth - 7), model);
    end else begin
      add_frame(random_start());
    end
  end
endfunction

function void check_model_change();
  for (int level = 0; level < depth; level++) begin
    expect_seen($sformatf("level %0d decision that an early copy would change", level),
                early_sensitive[level], 1);
    expect_seen($sformatf("level %0d decision that a late copy would change", level),
                late_sensitive[level], 1);
  end
  expect_seen("leaf that an early copy would change", early_sensitive[depth], 1);
  expect_seen("leaf that a late copy would change", late_sensitive[depth], 1);
  expect_seen("bias that an early copy would change", early_sensitive[depth+1], 1);
  expect_seen("bias that a late copy would change", late_sensitive[depth+1], 1);
endfunction

// frames of every length, the configuration on the port changing every cycle
function void plan_shadow();
  cfg_mode = CFG_NEAR;
  near_offset_low = -2;
  near_offset_high = 2;
  first_valid_percent = 50;
  for (int frame = 0; frame < 160; frame++) begin
    int start = random.chance(50) ? random.range(12, FRAME_POSITIONS - 1) : random_start();
    if (frame % 20 == 0 && change_allowed()) begin
      mark_change();
      add_frame(start, reachable_model());
    end else begin
      add_frame(start);
    end
    if (random.chance(25)) add_idle(random.range(1, 2));
  end
endfunction

function void check_shadow();
  expect_seen("result that the configuration on the port would change", unshadowed_differs, 20);
  expect_seen("load by a first tag of an invalid candidate", invalid_first_loads, 5);
  expect_seen("load within depth + 2 cycles of the one before", close_loads, 5);
endfunction

// resets in the middle of frames, and frames without a first slot after some of them
function void plan_reset();
  cfg_mode = CFG_NEAR;
  valid_percent = 90;
  for (int round = 0; round < 12; round++) begin
    int cut;
    repeat (random.range(
        1, 3
    )) begin
      if (change_allowed() && random.chance(40)) begin
        mark_change();
        add_frame(random_start(), reachable_model());
      end else begin
        add_frame(random_start());
      end
    end
    // cut the last frame short
    cut = random.below(12);
    while (cut > 0 && plan.size() > 1 && !plan[$].tag.first) begin
      void'(plan.pop_back());
      cut--;
    end
    add_reset(random.range(1, 4));
    if (round % 2 == 1) add_frame(random.range(0, 8), null, 1'b0, 1'b0);
  end
  add_frame(0);
endfunction

function void check_reset();
  expect_seen("valid candidate lost in reset", killed_valid, 10);
  expect_seen("valid result before the first load after reset", reset_zero_cfg, 5);
endfunction

function void plan_test(string name);
  case (name)
    "random": plan_random();
    "thresholds": plan_thresholds();
    "extremes": plan_extremes();
    "shift": plan_shift();
    "pass": plan_pass();
    "interleave": plan_interleave();
    "model_change": plan_model_change();
    "shadow": plan_shadow();
    "reset": plan_reset();
    default: fail($sformatf("unknown test %s", name));
  endcase
  add_idle(result_age + 1);
endfunction

function void check_test(string name);
  case (name)
    "random": check_random();
    "thresholds": check_thresholds();
    "extremes": check_extremes();
    "shift": check_shift();
    "pass": check_pass();
    "interleave": check_interleave();
    "model_change": check_model_change();
    "shadow": check_shadow();
    "reset": check_reset();
    default: ;
  endcase
  $display("%s chain, %0d trees of depth %0d: %0d cycles, %0d results, %0d passing", chain, trees,
           depth, cycle, results_checked, results_passed);
  $display("%s chain: %0d checks, %0d errors", chain, checks, errors);
endfunction
