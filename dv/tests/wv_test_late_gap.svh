// a late lane whose frame has a gap just before its run would reach 16 fails that tick alone and is
// accepted later without a slip
class wv_test_late_gap extends wv_align_test;
  function new();
    super.new("late_gap");
  endfunction

  virtual task body();
    int skews[LANES] = '{2, 2, 2, 2, 2, 2, 2, 2};
    wv_stim stims[$];
    wv_lane_fault fault;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 52; i++) stims.push_back(stim_with(-1, null));
    stims[5].fault[2] = delay_fault(3);
    fault = new();
    fault.gap_word = 7;
    fault.gap_cycles = 1;
    stims[20].fault[2] = fault;
    play(stims);
    settle();
    expect_model(env.align.slips[2] == 1 && slips() == 1, "lane 2 slipped once");
    expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == 4,
                 "one stretch by 4 after the gap");
    expect_model(lane_at(2, 1), "lane 2 is the read point");
    end_run();
  endtask
endclass

initial begin
  static wv_test_late_gap test = new();
  tests.push_back(test);
end
