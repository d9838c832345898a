// lanes that die and return: together, the read-point lane alone, and one lane again and again
class wv_test_recovery extends wv_align_test;
  function new();
    super.new("recovery");
  endfunction

  function wv_lane_fault return_fault(int skew);
    wv_lane_fault fault = new();
    fault.skew = skew;
    return fault;
  endfunction

  // every lane dies for two ticks, then the lanes return one by one at new skews. With no lane
  // held, the first lane back is judged alone and joins at once, by a stretch when it returns
  // later than before. The others join early or, once their run length is 16, by a stretch.
  task all_lanes_return();
    int skews[LANES] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int order[LANES] = '{0, 1, 2, 3, 4, 5, 6, 7};
    wv_stim stims[$];
    begin_run(skews);
    order.shuffle();
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 40; i++) stims.push_back(stim_with(-1, null));
    for (int m = 0; m < LANES; m++) begin
      int lane = order[m];
      int back = 8 + 2 * m;
      for (int i = 6; i < back; i++) stims[i].fault[lane] = dead_fault();
      stims[back].fault[lane] = return_fault(env.rng.range(0, 8));
      note($sformatf("recovery: lane %0d returns at skew %0d", lane, stims[back].fault[lane].skew));
    end
    play(stims);
    settle();
    expect_model(env.align.restarts == 0 && env.align.starts == 1,
                 "the first lane back joins without a start-up");
    for (int k = 0; k < LANES; k++)
      expect_model(env.align.in_sync(k), $sformatf("lane %0d back", k));
    end_run();
  endtask

  // the read-point lane dies and stays dead, so the read point moves back onto the next lane
  task read_point_dies();
    int skews[LANES];
    wv_stim stims[$];
    foreach (skews[k]) skews[k] = env.rng.range(0, 5);
    skews[2] = 8;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 24; i++) stims.push_back(stim_with(i >= 6 ? 2 : -1, dead_fault()));
    play(stims);

    // lane 2 returns with the ticks after the queued ones, so the read point is looked at before
    expect_model(env.align.skips == 1, "one skip onto the latest lane left");
    expect_model(!env.align.in_sync(2), "lane 2 out");
    settle();
    end_run();
  endtask

  // the read-point lane dies and comes back at its old skew
  task read_point_returns();
    int skews[LANES];
    wv_stim stims[$];
    foreach (skews[k]) skews[k] = env.rng.range(0, 5);
    skews[4] = 7;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 40; i++)
      stims.push_back(stim_with(i >= 6 && i < 10 ? 4 : -1, dead_fault()));
    play(stims);
    settle();
    expect_model(env.align.skips == 1 && env.align.stretches == 1,
                 "one skip when it died and one stretch when it returned");
    expect_model(lane_at(4, 1), "lane 4 is the read point again");
    end_run();
  endtask

  // one lane dies for a tick every few ticks over a long run
  task lane_flaps();
    int skews[LANES];
    wv_stim stims[$];
    int lane = env.rng.below(LANES);
    foreach (skews[k]) skews[k] = env.rng.range(0, 8);
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 160; i++) begin
      wv_stim stim = stim_with(-1, null);
      if (i >= 6 && i < 140 && i % 5 == 1) stim.fault[lane] = dead_fault();
      stims.push_back(stim);
    end
    play(stims);
    settle();
    expect_model(env.align.slips[lane] >= 20, $sformatf("lane %0d slipped every few ticks", lane));
    expect_model(env.align.stretches == 0 && env.align.skips == 0,
                 "the lane returns at its old phase, so the read point never moves");
    expect_model(env.align.in_sync(lane), $sformatf("lane %0d back at the end", lane));
    end_run();
  endtask

  virtual task body();
    all_lanes_return();
    read_point_dies();
    read_point_returns();
    lane_flaps();
  endtask
endclass

initial begin
  static wv_test_recovery test = new();
  tests.push_back(test);
end
