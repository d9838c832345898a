// lanes moved 9, 12 and 15 cycles early or late are refused at every decision
class wv_test_out_of_range extends wv_align_test;
  function new();
    super.new("out_of_range");
  endfunction

  // the lanes of the mask move by their offsets through one dead tick, and stay there
  task moved_lanes(int offsets[LANES]);
    int skews[LANES];
    bit [7:0] moved = '0;
    wv_stim stims[$];
    foreach (skews[k]) skews[k] = 4;
    begin_run(skews);
    env.lookahead = 20;
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 30; i++) stims.push_back(stim_with(-1, null));
    foreach (offsets[k]) begin
      if (offsets[k] == 0) continue;
      moved[k] = 1;
      stims[6].fault[k] = dead_fault();
      stims[7].fault[k] = new();
      stims[7].fault[k].skew = 4 + offsets[k];
    end
    play(stims);
    settle();
    for (int k = 0; k < LANES; k++) begin
      if (!moved[k]) continue;
      expect_model(env.align.refusals[k] >= 20, $sformatf("lane %0d refused at every decision", k));
      expect_model(env.align.slips[k] == 1 && !env.align.in_sync(k), $sformatf(
                   "lane %0d slipped once and stays out", k));
    end
    expect_model(env.align.stretches == 0 && env.align.skips == 0, "the read point never moved");
    end_run();
    env.lookahead = 2;
  endtask

  virtual task body();
    int offsets[LANES];
    int choices[6] = '{9, -9, 12, -12, 15, -15};

    // one lane at a time
    foreach (choices[i]) begin
      foreach (offsets[k]) offsets[k] = 0;
      offsets[env.rng.below(LANES)] = choices[i];
      moved_lanes(offsets);
    end

    // three lanes at once, early and late
    foreach (offsets[k]) offsets[k] = 0;
    offsets[1] = 9;
    offsets[4] = -12;
    offsets[6] = 15;
    moved_lanes(offsets);
    foreach (offsets[k]) offsets[k] = 0;
    offsets[0] = -9;
    offsets[3] = 12;
    offsets[7] = -15;
    moved_lanes(offsets);
  endtask
endclass

initial begin
  static wv_test_out_of_range test = new();
  tests.push_back(test);
end
