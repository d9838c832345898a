// the read-point lane leaves one idle cycle before word 0 of tick T and sends one cycle later from
// then on: it fails T, is late by 1 at the decision of T + 1 and joins by a stretch of 1 at row 0
// of T + 2, with a frame for every tick
class wv_test_read_point_gap extends wv_align_test;

  localparam int GAP_LANE = 1;
  localparam int GAP_INDEX = 30;
  localparam int TICKS_AFTER = 64;
  localparam int FIRST_CHECKED = 12;
  localparam int LAST_UNCHECKED = 8;
  localparam int ERROR_SPACING = 10;

  int skews[LANES];

  // the first frame of the lane with a bit error, counted from T, then every tenth; -1 for none
  int first_errors[$];

  function new(string name = "read_point_gap");
    super.new(name);
    skews = '{2, 5, 2, 1, 3, 2, 0, 0};
    first_errors.push_back(-1);
  endfunction

  virtual task body();
    foreach (first_errors[i]) gap_round(first_errors[i]);
  endtask

  task gap_round(int first_error);
    wv_stim stims[$];
    wv_lane_fault fault = new();
    wv_tick_expect_t expected[$];
    bit hit[int];
    int old_skew = skews[GAP_LANE];
    int new_skew = skews[GAP_LANE] + 1;
    int first_good = 0;
    int rejoin;
    int crc_errors = 0;
    bit [15:0] gap_tick;
    bit [31:0] value;

    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < GAP_INDEX + TICKS_AFTER; i++) stims.push_back(stim_with(-1, null));
    fault.skew = new_skew;
    stims[GAP_INDEX].fault[GAP_LANE] = fault;

    // a payload bit of one data word, so only the CRC of the frame fails
    if (first_error >= 0) begin
      for (int x = first_error; GAP_INDEX + x < stims.size(); x += ERROR_SPACING) begin
        wv_stim stim = stims[GAP_INDEX+x];
        if (stim.fault[GAP_LANE] == null) stim.fault[GAP_LANE] = new();
        stim.fault[GAP_LANE].flip_word = (3 + x) % WORDS;
        stim.fault[GAP_LANE].flip_bit  = (7 * x + 11) % 60;
        hit[x] = 1;
      end
    end
    foreach (stims[i]) env.queue(stims[i]);

    // each failed frame before the return puts it off by one tick; the pattern never fails two
    // frames in a row, which would let the read point skip instead
    while (hit.exists(first_good)) first_good++;
    rejoin = first_good + 2;
    note($sformatf("%s: lane %0d from skew %0d to %0d, first bit error %0d after T, back at T + %0d",
                   name, GAP_LANE, old_skew, new_skew, first_error, rejoin));

    // lane 1 holds the read point at read delay 1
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
      wv_tick_expect_t want;
      now_skews[GAP_LANE] = x >= 0 ? new_skew : old_skew;
      want.tick = gap_tick + 16'(x);
      want.lane_fail = x >= 0 && (x < rejoin || hit.exists(x)) ? 8'(1 << GAP_LANE) : 8'h00;
      want.out_of_sync = x >= 1 && x < rejoin ? 8'(1 << GAP_LANE) : 8'h00;
      want.used = ~want.lane_fail | (x >= rejoin ? 8'(1 << GAP_LANE) : 8'h00);
      want.stretched = x == rejoin;
      want.moved = 0;
      want.period = x == rejoin ? WORDS + 1 : WORDS;
      want.delivered = latency_from_skews(x < rejoin ? old_skew : new_skew, now_skews, ~want.used);
      expected.push_back(want);
    end
    foreach (hit[x]) if (x >= rejoin) crc_errors++;
    check_ticks(expected, gap_tick);

    for (int k = 0; k < LANES; k++) begin
      if (k == GAP_LANE) check_lane_counters(k, crc_errors, 1, 1, 0, "at the end");
      else check_lane_counters(k, 0, 0, 0, 0, "at the end");
    end
    env.read_reg("STRETCHES", value);
    check(value == 1, $sformatf("STRETCHES %0d, expected 1", value));
    expect_model(env.align.slips[GAP_LANE] == 1 && slips() == 1, "lane 1 slipped once");
    expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == 1 &&
                 env.align.skips == 0, "one stretch by 1 and no skip");
    expect_model(lane_at(GAP_LANE, 1), "lane 1 back at read delay 1");
    end_run();
  endtask
endclass

initial begin
  static wv_test_read_point_gap test = new();
  tests.push_back(test);
end
