// every lane at one skew leaves one idle cycle before word 0 of tick T and sends one cycle later
// from then on. Every lane fails T, so no lane is held at the decision of T and the read point
// stays. At the decision of T + 1 no lane is held either, and the lanes are ready with their frames
// of T, late by the gap. Judged against each other alone they are all accepted, so the read point
// is stretched by the gap and every lane joins at row 0 of T + 2. Every tick gets a frame. One
// round per skew.
class wv_test_review_gap_all extends wv_align_test;

  localparam int GAP_INDEX = 30;
  localparam int GAP = 1;
  localparam int TICKS_AFTER = 40;
  localparam int FIRST_CHECKED = 12;
  localparam int LAST_UNCHECKED = 8;

  int round_skews[$];

  function new();
    super.new("review_gap_all");
    round_skews = '{1, 4, 7};
  endfunction

  virtual task body();
    foreach (round_skews[i]) gap_round(round_skews[i]);
  endtask

  task gap_round(int skew);
    int skews[LANES];
    int now_skews[LANES];
    wv_stim stims[$];
    wv_tick_expect_t expected[$];
    wv_apb_result_t result;
    bit [15:0] gap_tick;
    bit [31:0] value;
    longint t_gap;

    foreach (skews[k]) skews[k] = skew;
    foreach (now_skews[k]) now_skews[k] = skew + GAP;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < GAP_INDEX + TICKS_AFTER; i++) stims.push_back(stim_with(-1, null));
    stims[GAP_INDEX].delay = GAP;
    foreach (stims[i]) env.queue(stims[i]);
    note($sformatf("%s: every lane at skew %0d, gap of %0d before stimulus %0d", name, skew, GAP,
                   GAP_INDEX));

    env.wait_sent(stims[GAP_INDEX-8]);
    for (int k = 0; k < LANES; k++)
      expect_model(lane_at(k, 1), $sformatf("lane %0d at read delay 1 before the gap", k));

    // the read point stays through T + 1, so t of T is 16 cycles after t of T - 1, which static
    // skew makes exact; row 0 of T + 1 is read in t_T + 3 and row 0 of T + 2 after the stretch in
    // t_T + 16 + GAP + 3
    env.wait_sent(stims[GAP_INDEX]);
    t_gap = stims[GAP_INDEX-1].slot.t_cycle + WORDS;
    env.wait_until(t_gap + 8);
    env.apb.read(env.address("STATUS"), value, result);
    check(value[1:0] == 2'd2 && value[15:8] == 8'h00, $sformatf(
          "STATUS %08h in cycle t + %0d of T, expected run with no lane in sync", value,
          result.setup - t_gap));
    env.wait_until(t_gap + WORDS + GAP + 3 + 6);
    env.apb.read(env.address("STATUS"), value, result);
    check(value[1:0] == 2'd2 && value[15:8] == 8'hFF, $sformatf(
          "STATUS %08h in cycle t + %0d of T, expected run with every lane in sync", value,
          result.setup - t_gap));

    env.wait_sent(stims[$]);
    settle();
    gap_tick = stims[GAP_INDEX].slot.tick;
    for (int i = FIRST_CHECKED; i < stims.size() - LAST_UNCHECKED; i++) begin
      int x = i - GAP_INDEX;
      wv_tick_expect_t want;
      want.tick = gap_tick + 16'(x);
      want.lane_fail = x == 0 || x == 1 ? 8'hFF : 8'h00;
      want.out_of_sync = x == 1 ? 8'hFF : 8'h00;
      want.used = ~want.lane_fail;
      want.stretched = x == 2;
      want.moved = 0;
      want.period = x == 2 ? WORDS + GAP : WORDS;
      if (want.used == 0) want.delivered = UNKNOWN;
      else if (x < 0) want.delivered = latency_from_skews(skew, skews, ~want.used);
      else want.delivered = latency_from_skews(skew + GAP, now_skews, ~want.used);
      expected.push_back(want);
    end
    check_ticks(expected, gap_tick);

    env.read_reg("STRETCHES", value);
    check(value == 1, $sformatf("STRETCHES %0d, expected 1", value));
    for (int k = 0; k < LANES; k++) check_lane_counters(k, 0, 1, 1, 0, "at the end");
    expect_model(env.align.restarts == 0 && env.align.starts == 1, "no return to idle");
    expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == GAP &&
                 env.align.skips == 0, "one stretch by the gap and no skip");
    for (int k = 0; k < LANES; k++) begin
      expect_model(env.align.slips[k] == 1 && env.align.joins[k] == 2, $sformatf(
                   "lane %0d slipped once and joined again by the stretch", k));
      expect_model(lane_at(k, 1), $sformatf("lane %0d at read delay 1 at the end", k));
    end
    end_run();
  endtask
endclass

initial begin
  static wv_test_review_gap_all test = new();
  tests.push_back(test);
end
