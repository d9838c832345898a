class wv_chain_test_showers extends wv_chain_test;

  localparam int TICKS = 96;

  // a forest that does not separate the kinds passes both at about the same rate. With 90 or more
  // showers of each kind the difference of the two fractions has a standard deviation of at most
  // 0.075, so 0.2 lies well above chance and well below what the trainer reaches on its check set
  // (0.41 for jets, 0.96 for e/gamma clusters)
  localparam real SEPARATION_MIN = 0.2;
  localparam int SHOWERS_MIN = 90;

  int passed[CLASSES][2];
  int seen  [CLASSES][2];

  function new();
    super.new("showers");
  endfunction

  // first in list order of the candidates within reach of the shower's centre
  static function int leading_candidate(wv_frame frame, int first, wv_shower_t shower);
    for (int k = first; k < first + JETS; k++) begin
      bit [63:0] word = frame.data[k];
      bit valid = first == 0 ? word[30] : word[50];
      int row = first == 0 ? int'(word[24:21]) : int'(word[43:40]);
      int col = first == 0 ? int'(word[28:25]) : int'(word[47:44]);
      int dr = row > shower.row ? row - shower.row : shower.row - row;
      int dc = col > shower.col ? col - shower.col : shower.col - col;
      if (valid && dr <= MATCH_DISTANCE && dc <= MATCH_DISTANCE) return k;
    end
    return -1;
  endfunction

  function void count_shower(wv_frame trigger_frame, wv_frame classified, wv_shower_t shower);
    for (int cls = 0; cls < CLASSES; cls++) begin
      int k = leading_candidate(trigger_frame, cls * JETS, shower);
      if (k < 0) continue;
      seen[cls][shower.eg]++;
      if (wv_chain_model::result_in(classified, k) >> 8) passed[cls][shower.eg]++;
    end
  endfunction

  function real fraction(int cls, bit eg);
    return seen[cls][eg] == 0 ? 0.0 : real'(passed[cls][eg]) / real'(seen[cls][eg]);
  endfunction

  function void report(int cls, string name, bit signal_eg);
    string signal = signal_eg ? "e/gamma" : "hadronic";
    string background = signal_eg ? "hadronic" : "e/gamma";
    real   separation = fraction(cls, signal_eg) - fraction(cls, !signal_eg);
    $display(
        "%s forest at pass threshold %0d: passes %.3f of %s showers (%0d of %0d) and %.3f of %s showers (%0d of %0d)",
        name, forest.pass_thr[cls], fraction(cls, signal_eg), signal, passed[cls][signal_eg],
        seen[cls][signal_eg], fraction(cls, !signal_eg), background, passed[cls][!signal_eg],
        seen[cls][!signal_eg]);
    check(seen[cls][0] >= SHOWERS_MIN && seen[cls][1] >= SHOWERS_MIN, $sformatf(
          "%s forest: %0d hadronic and %0d e/gamma showers with a candidate, expected %0d of each",
          name,
          seen[cls][0],
          seen[cls][1],
          SHOWERS_MIN
          ));
    check(separation >= SEPARATION_MIN, $sformatf(
          "%s forest: passes %.3f more of %s than of %s showers, expected at least %.2f",
          name,
          separation,
          signal,
          background,
          SEPARATION_MIN
          ));
  endfunction

  virtual task body();
    wv_stim stims[$];
    wv_shower_t showers[$];
    int shower_tick[$];

    if (!load_case()) return;
    env.check_registers();
    fork
      configure_trigger();
      env.load_forest(forest);
    join
    env.check_registers();

    // the showers back to back after start-up
    start_trigger(16'h5000);
    for (int tick = 0; tick < TICKS; tick++) begin
      wv_stim stim = new();
      wv_shower_t placed[$];
      stim.towers = maker.tick(placed);
      foreach (placed[i]) begin
        showers.push_back(placed[i]);
        shower_tick.push_back(tick);
      end
      env.trigger.queue(stim);
      stims.push_back(stim);
    end
    foreach (stims[tick]) begin
      env.trigger.wait_sent(stims[tick]);
      env.trigger.wait_received(stims[tick].slot);
      check(stims[tick].slot.received, $sformatf(
            "no trigger processor frame for shower tick %0d", tick));
    end
    env.finish();

    foreach (showers[i]) begin
      wv_slot slot = stims[shower_tick[i]].slot;
      wv_chain_frame frame = null;
      if (!slot.received) continue;
      foreach (env.model.frames[j]) begin
        if (env.model.frames[j].s == slot.arrival) frame = env.model.frames[j];
      end
      if (frame == null || !frame.received) begin
        check(0, $sformatf("no classifier frame for shower tick %0d", shower_tick[i]));
        continue;
      end
      count_shower(slot.actual, frame.actual, showers[i]);
    end
    report(CLASS_EG, "e/gamma", 1);
    report(CLASS_JET, "jet", 0);
    env.check_registers();
  endtask

endclass

initial begin
  static wv_chain_test_showers test = new();
  tests.push_back(test);
end
