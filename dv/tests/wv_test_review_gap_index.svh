// the read-point lane leaves one idle cycle before word 0 of tick T and sends one cycle later from
// then on, and its frame of T + 1 carries a bit error in the word index of word 3. The lane is
// ready at neither the decision of T + 1 nor that of T + 2, so the read point skips T + 3 onto the
// latest other lane. The lane is then out of sync in both ticks read before every later decision,
// so it takes the read point back by a stretch only at the first decision at which its run length
// is 16.
class wv_test_review_gap_index extends wv_align_test;

  localparam int GAP_LANE = 1;
  localparam int GAP_INDEX = 30;
  localparam int TICKS_AFTER = 40;
  localparam int FIRST_CHECKED = 12;
  localparam int LAST_UNCHECKED = 8;
  localparam int BROKEN_WORD = 3;
  localparam int INDEX_LOW = 60;

  // the broken frame of T + 1 sets the run length to 0, so the frame of T + 2 starts the run that
  // reaches 16 with the frame of T + 17. That frame makes the lane ready at the decision of
  // T + 18, and the lane joins at row 0 of T + 19.
  localparam int RUN_FIRST = 2;
  localparam int REJOIN = RUN_FIRST + 15 + 2;

  function new();
    super.new("review_gap_index");
  endfunction

  virtual task body();
    int skews[LANES] = '{2, 5, 2, 1, 3, 2, 0, 0};
    bit [7:0] gap_mask = 8'(1 << GAP_LANE);
    wv_stim stims[$];
    wv_lane_fault fault = new();
    wv_tick_expect_t expected[$];
    wv_slot slot;
    bit [15:0] gap_tick;
    bit [31:0] value;
    int old_skew = skews[GAP_LANE];
    int new_skew = old_skew + 1;
    int index_bit = INDEX_LOW + env.rng.below(4);
    int latest = 0;
    int latest_lane = -1;
    int surplus;
    int stretch;

    // the other lanes hold read delays from 3 up, so each decision from T to T + 2 has a surplus
    // of the smallest less one, and after the skip the latest of them is at read delay 1
    for (int k = 0; k < LANES; k++) begin
      if (k == GAP_LANE) continue;
      if (latest_lane < 0 || skews[k] > latest) begin
        latest = skews[k];
        latest_lane = k;
      end
    end
    surplus = old_skew - latest;

    // at the decision of T + 4 and later the newest good frame of the lane is one cycle behind its
    // old phase, against a read point moved earlier by the surplus. The held lanes then have a
    // fill of 4 at most, which leaves room for the stretch.
    stretch = new_skew - latest;

    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < GAP_INDEX + TICKS_AFTER; i++) stims.push_back(stim_with(-1, null));
    fault.skew = new_skew;
    stims[GAP_INDEX].fault[GAP_LANE] = fault;
    stims[GAP_INDEX+1].fault[GAP_LANE] = wv_lane_fault::bit_error(BROKEN_WORD, index_bit);
    foreach (stims[i]) env.queue(stims[i]);
    note($sformatf("%s: lane %0d from skew %0d to %0d, bit %0d of word %0d flipped in T + 1, surplus %0d, stretch %0d",
                   name, GAP_LANE, old_skew, new_skew, index_bit, BROKEN_WORD, surplus, stretch));

    env.wait_sent(stims[GAP_INDEX-8]);
    for (int k = 0; k < LANES; k++) begin
      expect_model(lane_at(k, 1 + old_skew - skews[k]), $sformatf(
                   "lane %0d at read delay %0d before the gap, expected %0d", k,
                   env.align.read_delay(k), 1 + old_skew - skews[k]));
    end

    env.wait_sent(stims[$]);
    settle();
    gap_tick = stims[GAP_INDEX].slot.tick;
    for (int i = FIRST_CHECKED; i < stims.size() - LAST_UNCHECKED; i++) begin
      int x = i - GAP_INDEX;
      int now_skews[LANES] = skews;
      int read_point_skew = x < 3 ? old_skew : x < REJOIN ? latest : new_skew;
      wv_tick_expect_t want;
      if (x == 3) continue;
      now_skews[GAP_LANE] = x >= 0 ? new_skew : old_skew;
      want.tick = gap_tick + 16'(x);
      want.lane_fail = x >= 0 && x < REJOIN ? gap_mask : 8'h00;
      want.out_of_sync = x >= 1 && x < REJOIN ? gap_mask : 8'h00;
      want.used = ~want.lane_fail;
      want.stretched = x == REJOIN;
      want.moved = x == 4;
      want.period = x == 4 ? 2 * WORDS - surplus : x == REJOIN ? WORDS + stretch : WORDS;
      want.delivered = latency_from_skews(read_point_skew, now_skews, ~want.used);
      expected.push_back(want);
    end
    check_ticks(expected, gap_tick);
    check_no_frame(gap_tick + 16'd3, $sformatf("tick %0d (T + 3)", gap_tick + 16'd3));

    // read delays of the moved and the stretched read point
    slot = env.slot_of_tick(gap_tick + 16'd4);
    expect_model(slot != null && slot.delay[latest_lane] == 1, $sformatf(
                 "lane %0d at read delay 1 after the skip", latest_lane));
    slot = env.slot_of_tick(gap_tick + 16'(REJOIN));
    expect_model(slot != null && slot.delay[GAP_LANE] == 1, "lane 1 back at read delay 1");

    for (int k = 0; k < LANES; k++) begin
      if (k == GAP_LANE) check_lane_counters(k, 0, 1, 1, 0, "at the end");
      else check_lane_counters(k, 0, 0, 0, 0, "at the end");
    end
    env.read_reg("STRETCHES", value);
    check(value == 2, $sformatf("STRETCHES %0d, expected 2", value));
    expect_model(env.align.skips == 1 && env.align.skip_sizes[0] == surplus, $sformatf(
                 "one skip with surplus %0d", surplus));
    expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == stretch, $sformatf(
                 "one stretch by %0d", stretch));
    expect_model(env.align.slips[GAP_LANE] == 1 && slips() == 1 && refusals() == 0,
                 "lane 1 slipped once and no lane was refused");
    expect_model(env.align.joins[GAP_LANE] == 2 && env.align.restarts == 0,
                 "lane 1 joined once after start-up");
    expect_model(lane_at(GAP_LANE, 1), "lane 1 at read delay 1 at the end");
    end_run();
  endtask
endclass

initial begin
  static wv_test_review_gap_index test = new();
  tests.push_back(test);
end
