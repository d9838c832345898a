// every lane at one skew sends nothing for ticks T and T + 1 and resumes with T + 2 one cycle later
// than before. Every lane fails T, so no lane is held at the decisions of T to T + 3 and the read
// point stays. No lane is ready at the decisions of T, T + 1 and T + 2. At the decision of T + 3
// every lane is ready with its frame of T + 2, late by 1. It was due at the start of none of T + 1
// to T + 3 and its run length is 1, but with no lane held every allowed late lane is accepted, so
// the read point is stretched by 1 and every lane joins at row 0 of T + 4. No tick is lost.
class wv_test_review_all_silent extends wv_align_test;

  localparam int SILENT_INDEX = 30;
  localparam int SILENT_TICKS = 2;
  localparam int GAP = 1;
  localparam int TICKS_AFTER = 40;
  localparam int FIRST_CHECKED = 12;
  localparam int LAST_UNCHECKED = 8;

  int round_skews[$];

  function new();
    super.new("review_all_silent");
    round_skews = '{0, 5, 8};
  endfunction

  virtual task body();
    foreach (round_skews[i]) silent_round(round_skews[i]);
  endtask

  task silent_round(int skew);
    int skews[LANES];
    int now_skews[LANES];
    int rejoin = SILENT_TICKS + 2;
    wv_stim stims[$];
    wv_tick_expect_t expected[$];
    bit [15:0] silent_tick;
    bit [31:0] value;

    foreach (skews[k]) skews[k] = skew;
    foreach (now_skews[k]) now_skews[k] = skew + GAP;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < SILENT_INDEX + TICKS_AFTER; i++) begin
      wv_stim stim = stim_with(-1, null);
      if (i >= SILENT_INDEX && i < SILENT_INDEX + SILENT_TICKS)
        foreach (stim.fault[k]) stim.fault[k] = dead_fault();
      stims.push_back(stim);
    end
    stims[SILENT_INDEX+SILENT_TICKS].delay = GAP;
    foreach (stims[i]) env.queue(stims[i]);
    note($sformatf("%s: every lane at skew %0d silent for stimuli %0d and %0d", name, skew,
                   SILENT_INDEX, SILENT_INDEX + 1));

    env.wait_sent(stims[SILENT_INDEX-8]);
    for (int k = 0; k < LANES; k++)
      expect_model(lane_at(k, 1), $sformatf("lane %0d at read delay 1 before the silence", k));

    env.wait_sent(stims[$]);
    settle();
    silent_tick = stims[SILENT_INDEX].slot.tick;

    // every lane fails T to T + 3, the frame of T + 4 follows 16 + 1 cycles after that of T + 3
    for (int i = FIRST_CHECKED; i < stims.size() - LAST_UNCHECKED; i++) begin
      int x = i - SILENT_INDEX;
      wv_tick_expect_t want;
      want.tick = silent_tick + 16'(x);
      want.lane_fail = x >= 0 && x < rejoin ? 8'hFF : 8'h00;
      want.out_of_sync = x >= 1 && x < rejoin ? 8'hFF : 8'h00;
      want.used = ~want.lane_fail;
      want.stretched = x == rejoin;
      want.moved = 0;
      want.period = x == rejoin ? WORDS + GAP : WORDS;
      if (want.used == 0) want.delivered = UNKNOWN;
      else if (x < 0) want.delivered = latency_from_skews(skew, skews, ~want.used);
      else want.delivered = latency_from_skews(skew + GAP, now_skews, ~want.used);
      expected.push_back(want);
    end
    check_ticks(expected, silent_tick);

    env.read_reg("STRETCHES", value);
    check(value == 1, $sformatf("STRETCHES %0d, expected 1", value));
    for (int k = 0; k < LANES; k++) check_lane_counters(k, 0, 1, 1, 0, "at the end");
    expect_model(env.align.restarts == 0 && env.align.starts == 1, "no return to idle");
    expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == GAP &&
                 env.align.skips == 0, "one stretch by the gap and no skip");
    for (int k = 0; k < LANES; k++) begin
      expect_model(env.align.waits[k] == 0 && env.align.refusals[k] == 0, $sformatf(
                   "lane %0d neither waited nor was refused", k));
      expect_model(env.align.slips[k] == 1 && env.align.joins[k] == 2, $sformatf(
                   "lane %0d slipped once and joined again by the stretch", k));
      expect_model(lane_at(k, 1), $sformatf("lane %0d at read delay 1 at the end", k));
    end
    end_run();
  endtask
endclass

initial begin
  static wv_test_review_all_silent test = new();
  tests.push_back(test);
end
