// the read-point lane L at skew 8 (read delay 1), lane M at skew 7 (read delay 2) and the other
// lanes at skews 1 to 6. In every round L leaves one idle cycle before word 0 of tick T and stays
// one cycle later, then leaves out word 7 of its frame of T + 4 and so returns to its old phase.
// L fails T and T + 1 and is taken back by a stretch of 1 at row 0 of T + 2, with M then at read
// delay 3. At T + 4 its reads of rows 0 to 14 are in place with fill n = 1 while row 15 finds word
// 0 of T + 5, so it is held, bounds the surplus to 0 and slips. It is not ready at the decision of
// T + 5, since its frame of T + 4 is broken, and its frame of T + 5 makes it early with o = -1 at
// the decision of T + 6. It joins at row 0 of T + 7 with read delay 2. The decisions of T + 5 to
// T + 7 have surplus 2, 1 and 1, so T + 8 is skipped and the read point moves 1 cycle earlier,
// back onto L at read delay 1. Every round costs one tick.
class wv_test_review_phase_alternates extends wv_align_test;

  localparam int FIRST_ROUND = 30;
  localparam int ROUNDS = 3;
  localparam int ROUND_TICKS = 12;
  localparam int DROP_AFTER = 4;
  localparam int DROPPED_WORD = 7;
  localparam int SKIPPED = 8;
  localparam int TICKS_AFTER = 12;
  localparam int FIRST_CHECKED = 12;
  localparam int LAST_UNCHECKED = 8;
  localparam int READ_POINT_SKEW = 8;

  function new();
    super.new("review_phase_alternates");
  endfunction

  // place of a stimulus in its round, or -1 before the first round and after the last
  function int place(int i);
    if (i < FIRST_ROUND || i >= FIRST_ROUND + ROUNDS * ROUND_TICKS) return -1;
    return (i - FIRST_ROUND) % ROUND_TICKS;
  endfunction

  virtual task body();
    int skews[LANES];
    int lane = env.rng.below(LANES);
    int partner = (lane + 1 + env.rng.below(LANES - 1)) % LANES;
    bit [7:0] lane_mask = 8'(1 << lane);
    wv_stim stims[$];
    wv_tick_expect_t expected[$];
    bit [15:0] first_tick;
    bit [31:0] value;

    // a lane at skew 0 would be read with delay 9 and block the stretch
    foreach (skews[k]) skews[k] = env.rng.range(1, 6);
    skews[lane] = READ_POINT_SKEW;
    skews[partner] = READ_POINT_SKEW - 1;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < FIRST_ROUND + ROUNDS * ROUND_TICKS + TICKS_AFTER; i++) begin
      wv_stim stim = stim_with(-1, null);
      if (place(i) == 0) stim.fault[lane] = delay_fault(1);
      if (place(i) == DROP_AFTER) begin
        wv_lane_fault fault = new();
        fault.drop_word = DROPPED_WORD;
        stim.fault[lane] = fault;
      end
      stims.push_back(stim);
    end
    foreach (stims[i]) env.queue(stims[i]);
    note($sformatf("%s: lane %0d alternates its phase, lane %0d at skew %0d", name, lane,
                   partner, READ_POINT_SKEW - 1));

    env.wait_sent(stims[FIRST_ROUND-8]);
    for (int k = 0; k < LANES; k++) begin
      expect_model(lane_at(k, 1 + READ_POINT_SKEW - skews[k]), $sformatf(
                   "lane %0d at read delay %0d before the first round, expected %0d", k,
                   env.align.read_delay(k), 1 + READ_POINT_SKEW - skews[k]));
    end

    env.wait_sent(stims[$]);
    settle();
    first_tick = stims[FIRST_ROUND].slot.tick;

    // per place in the round: L fails 0, 1 and 4 to 6, the read point sits one cycle later from
    // place 2 to place 7, and the frame after the skip comes 2 * 16 - 1 cycles after place 7
    for (int i = FIRST_CHECKED; i < stims.size() - LAST_UNCHECKED; i++) begin
      int x = place(i);
      int now_skews[LANES] = skews;
      int read_point = READ_POINT_SKEW;
      wv_tick_expect_t want;
      want.tick = first_tick + 16'(i - FIRST_ROUND);
      if (x == SKIPPED) begin
        check_no_frame(want.tick, $sformatf("tick %0d (T + %0d)", want.tick, i - FIRST_ROUND));
        continue;
      end
      if (x >= 0 && x < DROP_AFTER) now_skews[lane] = READ_POINT_SKEW + 1;
      if (x >= 2 && x < SKIPPED) read_point = READ_POINT_SKEW + 1;
      want.lane_fail = x == 0 || x == 1 || x >= DROP_AFTER && x < 7 ? lane_mask : 8'h00;
      want.out_of_sync = x == 1 || x == 5 || x == 6 ? lane_mask : 8'h00;
      want.used = ~want.lane_fail;
      want.stretched = x == 2;
      want.moved = x == SKIPPED + 1;
      want.period = x == 2 ? WORDS + 1 : (x == SKIPPED + 1 ? 2 * WORDS - 1 : WORDS);
      want.delivered = latency_from_skews(read_point, now_skews, ~want.used);
      expected.push_back(want);
    end
    check_ticks(expected, first_tick);

    env.read_reg("STRETCHES", value);
    check(value == 2 * ROUNDS, $sformatf("STRETCHES %0d, expected %0d", value, 2 * ROUNDS));
    for (int k = 0; k < LANES; k++) begin
      if (k == lane) check_lane_counters(k, 0, 2 * ROUNDS, 2 * ROUNDS, 0, "at the end");
      else check_lane_counters(k, 0, 0, 0, 0, "at the end");
    end
    expect_model(env.align.stretches == ROUNDS && env.align.skips == ROUNDS, $sformatf(
                 "%0d stretches and %0d skips, expected %0d of each", env.align.stretches,
                 env.align.skips, ROUNDS));
    for (int r = 0; r < ROUNDS && r < env.align.stretches && r < env.align.skips; r++)
      expect_model(env.align.stretch_sizes[r] == 1 && env.align.skip_sizes[r] == 1, $sformatf(
                   "round %0d: stretch by %0d and skip by %0d, expected 1 and 1", r,
                   env.align.stretch_sizes[r], env.align.skip_sizes[r]));
    expect_model(env.align.slips[lane] == 2 * ROUNDS && slips() == 2 * ROUNDS && refusals() == 0,
                 $sformatf("lane %0d slipped twice a round and was never refused", lane));
    expect_model(env.align.waits[lane] == 0 && env.align.joins[lane] == 1 + 2 * ROUNDS, $sformatf(
                 "lane %0d joined twice a round and never waited", lane));
    expect_model(lane_at(lane, 1) && lane_at(partner, 2), $sformatf(
                 "lane %0d back at read delay 1 and lane %0d at 2", lane, partner));
    end_run();
  endtask
endclass

initial begin
  static wv_test_review_phase_alternates test = new();
  tests.push_back(test);
end
