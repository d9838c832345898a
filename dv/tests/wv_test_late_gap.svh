// a lane falls 3 cycles behind, and the frame after the one that makes it ready has a further idle
// cycle after word 7. At the row 0 of the stretch by 3 its newest word 0 is too old, so it stays
// out without a slip and joins by a stretch of 1 at the next decision.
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
    for (int i = 0; i < 24; i++) stims.push_back(stim_with(-1, null));
    stims[5].fault[2] = delay_fault(3);
    fault = new();
    fault.gap_word = 7;
    fault.gap_cycles = 1;
    stims[6].fault[2] = fault;
    play(stims);
    settle();
    expect_model(env.align.slips[2] == 1 && slips() == 1, "lane 2 slipped once");
    expect_model(env.align.joins[2] == 2, "lane 2 joined once after start-up");
    expect_model(env.align.stretches == 2 && env.align.stretch_sizes[0] == 3 &&
                 env.align.stretch_sizes[1] == 1 && env.align.skips == 0,
                 "a stretch by 3 and one by 1 at the next decision");
    expect_model(stims[5].slot.lane_fail == 8'h04 && stims[6].slot.lane_fail == 8'h04 &&
                 stims[7].slot.lane_fail == 8'h04 && stims[8].slot.lane_fail == 8'h00,
                 "lane 2 fails the ticks of the delay, of the gap and of the first stretch");
    expect_model(lane_at(2, 1), "lane 2 is the read point");
    end_run();
  endtask
endclass

initial begin
  static wv_test_late_gap test = new();
  tests.push_back(test);
end
