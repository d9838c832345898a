// the read-point lane F at skew 8, the other lanes at skews 0 to 4. From tick T on, lane F sends
// nothing for three ticks and then three good frames at its old phase, again and again. Its loss
// counts the decisions of T to T + 2 with surplus s = 8 - M, where M is the largest skew of the
// others, so T + 3 is skipped and the read point moves back onto the latest of them. From then on
// lane F is due at the start of none of the ticks that rule 3 looks at when it is ready, late by
// s, and its run length never reaches 16, so it waits and the read point never moves again.
class wv_test_read_point_flaps extends wv_align_test;

  localparam int FLAP_INDEX = 30;
  localparam int FLAP_TICKS = 3;
  localparam int TICKS_AFTER = 102;
  localparam int FIRST_CHECKED = 12;
  localparam int LAST_UNCHECKED = 8;
  localparam int READ_POINT_SKEW = 8;

  function new();
    super.new("read_point_flaps");
  endfunction

  function bit sends(int x);
    return x < 0 || (x / FLAP_TICKS) % 2 == 1;
  endfunction

  virtual task body();
    int skews[LANES];
    int lane = env.rng.below(LANES);
    bit [7:0] lane_mask = 8'(1 << lane);
    int latest = 0;
    int surplus;
    int ready_count = 0;
    wv_stim stims[$];
    wv_tick_expect_t expected[$];
    bit [15:0] flap_tick;
    bit [31:0] value;

    foreach (skews[k]) skews[k] = env.rng.range(0, 4);
    skews[lane] = READ_POINT_SKEW;
    foreach (skews[k]) if (k != lane && skews[k] > latest) latest = skews[k];
    surplus = READ_POINT_SKEW - latest;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < FLAP_INDEX + TICKS_AFTER; i++) begin
      wv_stim stim = stim_with(-1, null);
      if (!sends(i - FLAP_INDEX)) stim.fault[lane] = dead_fault();
      stims.push_back(stim);
    end
    foreach (stims[i]) env.queue(stims[i]);
    note($sformatf("%s: lane %0d flaps from stimulus %0d, surplus %0d after its loss", name, lane,
                   FLAP_INDEX, surplus));

    env.wait_sent(stims[FLAP_INDEX-8]);
    for (int k = 0; k < LANES; k++) begin
      expect_model(lane_at(k, 1 + READ_POINT_SKEW - skews[k]), $sformatf(
                   "lane %0d at read delay %0d before the flaps, expected %0d", k,
                   env.align.read_delay(k), 1 + READ_POINT_SKEW - skews[k]));
    end

    env.wait_sent(stims[$]);
    settle();
    flap_tick = stims[FLAP_INDEX].slot.tick;

    // the frames of T to T + 2 are late against the other lanes by the surplus; from T + 4 the
    // latest other lane is read with read delay 1
    for (int i = FIRST_CHECKED; i < stims.size() - LAST_UNCHECKED; i++) begin
      int x = i - FLAP_INDEX;
      wv_tick_expect_t want;
      if (x == FLAP_TICKS) continue;
      want.tick = flap_tick + 16'(x);
      want.lane_fail = x >= 0 ? lane_mask : 8'h00;
      want.out_of_sync = x >= 1 ? lane_mask : 8'h00;
      want.used = ~want.lane_fail;
      want.stretched = 0;
      want.moved = x == FLAP_TICKS + 1;
      want.period = x == FLAP_TICKS + 1 ? 2 * WORDS - surplus : WORDS;
      want.delivered = latency_from_skews(x <= FLAP_TICKS ? READ_POINT_SKEW : latest, skews,
                                          ~want.used);
      expected.push_back(want);
      if (x > FLAP_TICKS && sends(x - 1)) ready_count++;
    end
    check_ticks(expected, flap_tick);
    check_no_frame(flap_tick + 16'(FLAP_TICKS), $sformatf(
                   "tick %0d (T + %0d)", flap_tick + 16'(FLAP_TICKS), FLAP_TICKS));

    env.read_reg("STRETCHES", value);
    check(value == 1, $sformatf("STRETCHES %0d, expected 1", value));
    check(value == env.align.stretches + env.align.skips, $sformatf(
          "STRETCHES %0d, model %0d stretches and %0d skips", value, env.align.stretches,
          env.align.skips));
    for (int k = 0; k < LANES; k++) begin
      if (k == lane) check_lane_counters(k, 0, 1, 1, 0, "at the end");
      else check_lane_counters(k, 0, 0, 0, 0, "at the end");
    end
    expect_model(env.align.skips == 1 && env.align.skip_sizes[0] == surplus &&
                 env.align.stretches == 0, $sformatf("one skip by %0d and no stretch", surplus));
    expect_model(env.align.slips[lane] == 1 && slips() == 1 && refusals() == 0,
                 $sformatf("lane %0d slipped once and was never refused", lane));
    expect_model(env.align.waits[lane] >= ready_count, $sformatf(
                 "lane %0d waited %0d times, expected %0d at least", lane, env.align.waits[lane],
                 ready_count));
    expect_model(!env.align.in_sync(lane), $sformatf("lane %0d still out", lane));
    end_run();
  endtask
endclass

initial begin
  static wv_test_read_point_flaps test = new();
  tests.push_back(test);
end
