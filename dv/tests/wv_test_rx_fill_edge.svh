// a held lane has a gap near the end of its frame at the decision, so its fill, and with it the
// bound n + o <= 9 of a late lane or the surplus of a skip, is smaller than its read delay. In half
// of the rounds a lane moved late is judged at the decision after its move, in the other half the
// read-point lane dies for good. Each round draws the lanes, the skews, the lateness and the word
// and length of the gap.
class wv_test_rx_fill_edge extends wv_align_test;
  localparam int ROUNDS = 32;

  function new();
    super.new("rx_fill_edge");
  endfunction

  task round(int number);
    int skews[LANES];
    wv_stim stims[$];
    wv_lane_fault gap;
    int late_lane = env.rng.below(LANES);
    int held_lane = (late_lane + 1 + env.rng.below(LANES - 1)) % LANES;
    int lateness = env.rng.range(1, 8);
    bit dies = env.rng.chance(50);
    int at = dies ? env.rng.range(6, 9) : env.rng.range(5, 8);
    int reader = (held_lane + 1) % LANES;
    int latest_left = 0;

    // the late lane starts at read delay 1, beside a lane that keeps the read point unless it dies
    if (reader == late_lane) reader = (held_lane + 2) % LANES;
    foreach (skews[k]) skews[k] = env.rng.range(4, 8);
    skews[late_lane] = 8;
    skews[reader] = 8;
    skews[held_lane] = env.rng.range(0, 8);
    if (dies) begin
      skews[reader] = env.rng.range(0, 7);
      skews[held_lane] = env.rng.range(0, 7);
      foreach (skews[k]) if (k != late_lane && skews[k] > 7) skews[k] = 7;
    end
    foreach (skews[k])
      if (k != late_lane && k != held_lane && skews[k] > latest_left) latest_left = skews[k];
    begin_run(skews);
    env.lookahead = 20;
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 40; i++) stims.push_back(stim_with(-1, null));
    if (dies) for (int i = 6; i < 40; i++) stims[i].fault[late_lane] = dead_fault();
    else stims[6].fault[late_lane] = delay_fault(lateness);
    gap = new();
    gap.gap_word = env.rng.range(11, 15);
    gap.gap_cycles = env.rng.range(1, 9);
    stims[at].fault[held_lane] = gap;
    note($sformatf(
         "rx_fill_edge: round %0d, lane %0d %s, lane %0d gap of %0d after word %0d in stimulus %0d",
         number,
         late_lane,
         dies ? "dies" : $sformatf(
             "late by %0d", lateness
         ),
         held_lane,
         gap.gap_cycles,
         gap.gap_word,
         at
         ));
    play(stims);
    settle();
    expect_model(env.align.slips[late_lane] >= 1, $sformatf("lane %0d slipped", late_lane));

    // unless the gap makes the held lane the latest one left, the read point moves back earlier
    if (dies && skews[held_lane] + gap.gap_cycles < latest_left)
      expect_model(env.align.skips >= 1, "the read point moved back earlier");
    end_run();
    env.lookahead = 2;
  endtask

  virtual task body();
    for (int number = 0; number < ROUNDS; number++) round(number);
  endtask
endclass

initial begin
  static wv_test_rx_fill_edge test = new();
  tests.push_back(test);
end
