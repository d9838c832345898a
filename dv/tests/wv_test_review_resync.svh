// every lane at zero skew goes out of sync while the cadence runs on, lane 0 returns 6 cycles earlier
// than before, then lane 1 returns 8 cycles ahead of lane 0. With no lane held, lane 0 is early and
// joins at once at read delay 7, and three decisions with a surplus of 6 skip a tick and move the
// read point onto it. Lane 1 is out of range before the skip and early by 8 after it.
class wv_test_review_resync extends wv_align_test;
  function new();
    super.new("review_resync");
  endfunction

  virtual task body();
    int skews[LANES] = '{0, 0, 0, 0, 0, 0, 0, 0};
    wv_stim stims[$];
    begin_run(skews);
    env.lookahead = 20;
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 40; i++) stims.push_back(stim_with(-1, null));
    for (int k = 0; k < LANES; k++) begin
      int back = k == 0 ? 9 : k == 1 ? 12 : 16;
      for (int i = 6; i < back; i++) stims[i].fault[k] = dead_fault();
      stims[back].fault[k] = new();
      stims[back].fault[k].skew = k == 1 ? -14 : -6;
    end
    play(stims);
    settle();
    expect_model(env.align.restarts == 0 && env.align.starts == 1, "no return to start-up");
    expect_model(env.align.skips == 1 && env.align.skip_sizes[0] == 6 && env.align.stretches == 0,
                 "one skip by 6 onto lane 0");
    expect_model(env.align.refusals[1] >= 1 && refusals() == env.align.refusals[1],
                 "lane 1 refused before the skip");
    expect_model(lane_at(0, 1) && lane_at(1, 9), "lane 0 at read delay 1, lane 1 at read delay 9");
    for (int k = 2; k < LANES; k++)
      expect_model(lane_at(k, 1), $sformatf("lane %0d back at read delay 1", k));
    end_run();
    env.lookahead = 2;
  endtask
endclass

initial begin
  static wv_test_review_resync test = new();
  tests.push_back(test);
end
