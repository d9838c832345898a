// the word index of word 15 turned into 0 with the CRC sealed over it: the word 0 that follows is a
// word 0 in order, so a lane can join on it and a lane in sync can move to it at a skip
class wv_test_rx_zero_index extends wv_align_test;
  function new();
    super.new("rx_zero_index");
  endfunction

  function wv_lane_fault zero_index_fault();
    wv_lane_fault fault = new();
    fault.index_word  = WORDS - 1;
    fault.index_value = 0;
    return fault;
  endfunction

  // lane 3 at the phase of the read point searches after a dead tick and joins on the word 0 that
  // follows the corrupted word
  task join_after_zero();
    int skews[LANES] = '{4, 4, 4, 4, 4, 4, 4, 4};
    wv_stim stims[$];
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 16; i++) stims.push_back(stim_with(-1, null));
    stims[6].fault[3] = dead_fault();
    stims[8].fault[3] = zero_index_fault();
    play(stims);
    settle();
    expect_model(env.align.joins[3] == 2 && lane_at(3, 1), "lane 3 joins again");
    expect_model(stims[9].slot.lane_fail == 8'h00,
                 "lane 3 passes the tick after the corrupted word");
    end_run();
  endtask

  // the read-point lane dies for good, and lane 4 has the corrupted word in the skipped tick
  task move_after_zero();
    int skews[LANES] = '{3, 3, 8, 3, 1, 3, 3, 3};
    wv_stim stims[$];
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 20; i++) stims.push_back(stim_with(i >= 6 ? 2 : -1, dead_fault()));
    stims[9].fault[4] = zero_index_fault();
    play(stims);

    // lane 2 returns with the ticks after the queued ones, so the read point is looked at before
    expect_model(env.align.skips == 1 && stims[9].slot.dropped, "tick 9 skipped");
    expect_model(stims[10].slot.lane_fail == 8'h04, "only lane 2 fails the tick after the skip");
    expect_model(lane_at(4, 3), "lane 4 stays in sync at read delay 3");
    settle();
    end_run();
  endtask

  virtual task body();
    join_after_zero();
    move_after_zero();
  endtask
endclass

initial begin
  static wv_test_rx_zero_index test = new();
  tests.push_back(test);
end
