// the read-point lane L at skew 8 leaves one idle cycle before word 0 of tick T and another before
// word 0 of T + 2, so it ends two cycles later than at first. It fails T and is late by 1 at the
// decision of T + 1, where it is accepted because it was in sync at the start of T. The read point
// is stretched by 1, but word 0 of T + 2 arrives too late for row 0 of T + 2 and the join fails.
// L was due at the start of T + 2. At the decision of T + 2 its frame of T + 1 makes it early with
// o = 0, so it is to join at row 0 of T + 3 with read delay 1, which fails again because its word
// 0 of T + 3 is one cycle later still. At the decision of T + 3 its frame of T + 2 makes it late
// by 1, and as a lane due at the start of T + 3 it is accepted. After a second stretch it joins at
// row 0 of T + 4. No tick is lost.
class wv_test_review_join_fails extends wv_align_test;

  localparam int GAP_INDEX = 30;
  localparam int TICKS_AFTER = 40;
  localparam int FIRST_CHECKED = 12;
  localparam int LAST_UNCHECKED = 8;
  localparam int READ_POINT_SKEW = 8;

  function new();
    super.new("review_join_fails");
  endfunction

  // read-point lane skew of the tick, as the read point has moved by then
  function int read_point_at(int x);
    return x < 2 ? READ_POINT_SKEW : (x < 4 ? READ_POINT_SKEW + 1 : READ_POINT_SKEW + 2);
  endfunction

  function int lane_skew_at(int x);
    return x < 0 ? READ_POINT_SKEW : (x < 2 ? READ_POINT_SKEW + 1 : READ_POINT_SKEW + 2);
  endfunction

  virtual task body();
    int skews[LANES];
    int lane = env.rng.below(LANES);
    bit [7:0] lane_mask = 8'(1 << lane);
    wv_stim stims[$];
    wv_lane_fault first_gap = new();
    wv_lane_fault second_gap = new();
    wv_tick_expect_t expected[$];
    bit [15:0] gap_tick;
    bit [31:0] value;

    // the other lanes need read delay 7 or less: after the first stretch they are read with 8,
    // and the second lateness of 1 must still fit
    foreach (skews[k]) skews[k] = env.rng.range(2, 4);
    skews[lane] = READ_POINT_SKEW;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < GAP_INDEX + TICKS_AFTER; i++) stims.push_back(stim_with(-1, null));
    first_gap.skew = READ_POINT_SKEW + 1;
    second_gap.skew = READ_POINT_SKEW + 2;
    stims[GAP_INDEX].fault[lane] = first_gap;
    stims[GAP_INDEX+2].fault[lane] = second_gap;
    foreach (stims[i]) env.queue(stims[i]);
    note($sformatf("%s: lane %0d one cycle later from stimulus %0d and again from %0d", name, lane,
                   GAP_INDEX, GAP_INDEX + 2));

    env.wait_sent(stims[GAP_INDEX-8]);
    for (int k = 0; k < LANES; k++) begin
      expect_model(lane_at(k, 1 + READ_POINT_SKEW - skews[k]), $sformatf(
                   "lane %0d at read delay %0d before the gap, expected %0d", k,
                   env.align.read_delay(k), 1 + READ_POINT_SKEW - skews[k]));
    end

    env.wait_sent(stims[$]);
    settle();
    gap_tick = stims[GAP_INDEX].slot.tick;

    // L fails T to T + 3, the frames of T + 2 and T + 4 come after a stretch by 1
    for (int i = FIRST_CHECKED; i < stims.size() - LAST_UNCHECKED; i++) begin
      int x = i - GAP_INDEX;
      int now_skews[LANES] = skews;
      wv_tick_expect_t want;
      now_skews[lane] = lane_skew_at(x);
      want.tick = gap_tick + 16'(x);
      want.lane_fail = x >= 0 && x < 4 ? lane_mask : 8'h00;
      want.out_of_sync = x >= 1 && x < 4 ? lane_mask : 8'h00;
      want.used = ~want.lane_fail;
      want.stretched = x == 2 || x == 4;
      want.moved = 0;
      want.period = want.stretched ? WORDS + 1 : WORDS;
      want.delivered = latency_from_skews(read_point_at(x), now_skews, ~want.used);
      expected.push_back(want);
    end
    check_ticks(expected, gap_tick);

    env.read_reg("STRETCHES", value);
    check(value == 2, $sformatf("STRETCHES %0d, expected 2", value));
    for (int k = 0; k < LANES; k++) begin
      if (k == lane) check_lane_counters(k, 0, 1, 1, 0, "at the end");
      else check_lane_counters(k, 0, 0, 0, 0, "at the end");
    end
    expect_model(env.align.stretches == 2 && env.align.stretch_sizes[0] == 1 &&
                 env.align.stretch_sizes[1] == 1 && env.align.skips == 0,
                 "two stretches by 1 and no skip");
    expect_model(env.align.slips[lane] == 1 && slips() == 1 && refusals() == 0,
                 $sformatf("lane %0d slipped once and was never refused", lane));
    expect_model(env.align.joins[lane] == 2 && env.align.waits[lane] == 0, $sformatf(
                 "lane %0d joined once after start-up and never waited", lane));
    expect_model(lane_at(lane, 1), $sformatf("lane %0d back at read delay 1", lane));
    end_run();
  endtask
endclass

initial begin
  static wv_test_review_join_fails test = new();
  tests.push_back(test);
end
