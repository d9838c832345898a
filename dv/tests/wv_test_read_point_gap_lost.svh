// two lanes at skew 6 share the read point and the other six sit at 0 or 1. One of the two leaves
// one idle cycle before word 0 of tick T and sends one cycle later from then on, so it fails T and
// T + 1 and takes the read point by a stretch of 1 at row 0 of T + 2. The other one stops for good
// in T + 4, which moves nothing, so every tick gives a frame 22 cycles after the words it used.
class wv_test_read_point_gap_lost extends wv_align_test;

  localparam int GAP_INDEX = 30;
  localparam int LOST_AFTER = 4;
  localparam int TICKS_AFTER = 48;
  localparam int FIRST_CHECKED = 12;
  localparam int LAST_UNCHECKED = 8;
  localparam int SHARED_SKEW = 6;

  function new();
    super.new("read_point_gap_lost");
  endfunction

  task lost_round(int gap_lane, int lost_lane);
    int skews[LANES];
    wv_stim stims[$];
    wv_lane_fault fault = new();
    wv_tick_expect_t expected[$];
    bit [7:0] gap_mask = 8'(1 << gap_lane);
    bit [7:0] lost_mask = 8'(1 << lost_lane);
    bit [15:0] gap_tick;
    bit [31:0] value;

    foreach (skews[k]) skews[k] = (k * 5 + gap_lane) % 3 == 0 ? 1 : 0;
    skews[gap_lane] = SHARED_SKEW;
    skews[lost_lane] = SHARED_SKEW;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < GAP_INDEX + TICKS_AFTER; i++) stims.push_back(stim_with(-1, null));
    fault.skew = SHARED_SKEW + 1;
    stims[GAP_INDEX].fault[gap_lane] = fault;
    for (int i = GAP_INDEX + LOST_AFTER; i < stims.size(); i++)
      stims[i].fault[lost_lane] = dead_fault();
    note($sformatf("%s: lane %0d gaps in stimulus %0d, lane %0d lost from stimulus %0d", name,
                   gap_lane, GAP_INDEX, lost_lane, GAP_INDEX + LOST_AFTER));
    foreach (stims[i]) env.queue(stims[i]);

    env.wait_sent(stims[GAP_INDEX-8]);
    for (int k = 0; k < LANES; k++) begin
      expect_model(lane_at(k, 1 + SHARED_SKEW - skews[k]), $sformatf(
                   "lane %0d at read delay %0d before the gap, expected %0d", k,
                   env.align.read_delay(k), 1 + SHARED_SKEW - skews[k]));
    end

    // the gapped lane holds the read point alone once the other one is lost
    env.wait_sent(stims[GAP_INDEX+LOST_AFTER+4]);
    expect_model(lane_at(gap_lane, 1) && !env.align.in_sync(lost_lane), $sformatf(
                 "lane %0d at read delay 1 and lane %0d out", gap_lane, lost_lane));

    env.wait_sent(stims[$]);
    settle();
    gap_tick = stims[GAP_INDEX].slot.tick;
    for (int i = FIRST_CHECKED; i < stims.size() - LAST_UNCHECKED; i++) begin
      int x = i - GAP_INDEX;
      int now_skews[LANES] = skews;
      wv_tick_expect_t want;
      if (x >= 0) now_skews[gap_lane] = SHARED_SKEW + 1;
      want.tick = gap_tick + 16'(x);
      want.lane_fail = (x >= 0 && x < 2 ? gap_mask : 8'h00) | (x >= LOST_AFTER ? lost_mask : 8'h00);
      want.out_of_sync = (x == 1 ? gap_mask : 8'h00) | (x > LOST_AFTER ? lost_mask : 8'h00);
      want.used = ~want.lane_fail;
      want.stretched = x == 2;
      want.moved = 0;
      want.period = x == 2 ? WORDS + 1 : WORDS;
      want.delivered = latency_from_skews(x < 2 ? SHARED_SKEW : SHARED_SKEW + 1, now_skews,
                                          ~want.used);
      expected.push_back(want);
    end
    check_ticks(expected, gap_tick);

    for (int k = 0; k < LANES; k++) begin
      if (k == gap_lane || k == lost_lane) check_lane_counters(k, 0, 1, 1, 0, "at the end");
      else check_lane_counters(k, 0, 0, 0, 0, "at the end");
    end
    env.read_reg("STRETCHES", value);
    check(value == 1, $sformatf("STRETCHES %0d, expected 1", value));
    expect_model(env.align.slips[gap_lane] == 1 && env.align.slips[lost_lane] == 1 && slips() == 2,
                 "the two lanes at skew 6 slipped once each");
    expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == 1 &&
                 env.align.skips == 0, "one stretch by 1 and no skip");
    end_run();
  endtask

  virtual task body();
    lost_round(5, 3);
    lost_round(2, 6);
  endtask
endclass

initial begin
  static wv_test_read_point_gap_lost test = new();
  tests.push_back(test);
end
