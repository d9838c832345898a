// the read-point lane L at skew 8, the other lanes at skews 0 to 4. L sends nothing for ticks T to
// T + 2, so the decisions of T to T + 2 count three with surplus s = 8 - M, where M is the largest
// skew of the others, and T + 3 is skipped. From T + 3 on L sends at its old phase, late by s,
// and every fifth of these frames fails its CRC. L was due at the start of none of the ticks that
// rule 3 looks at, so it waits at every decision at which it is ready. Each failed frame is a
// break that sets its run length to 0, the run length never exceeds 4, and L never returns.
class wv_test_review_noisy_return extends wv_align_test;

  localparam int LOSS_INDEX = 30;
  localparam int LOSS_TICKS = 3;
  localparam int ERROR_SPACING = 5;
  localparam int TICKS_AFTER = 60;
  localparam int FIRST_CHECKED = 12;
  localparam int LAST_UNCHECKED = 8;
  localparam int READ_POINT_SKEW = 8;

  function new();
    super.new("review_noisy_return");
  endfunction

  // frames of L from T + 3 on, counted from 0; the fifth of every five fails its CRC
  function bit frame_good(int x);
    return x < LOSS_TICKS || (x - LOSS_TICKS) % ERROR_SPACING != ERROR_SPACING - 1;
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
    bit [15:0] loss_tick;
    bit [31:0] value;

    foreach (skews[k]) skews[k] = env.rng.range(0, 4);
    skews[lane] = READ_POINT_SKEW;
    foreach (skews[k]) if (k != lane && skews[k] > latest) latest = skews[k];
    surplus = READ_POINT_SKEW - latest;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < LOSS_INDEX + TICKS_AFTER; i++) begin
      int x = i - LOSS_INDEX;
      wv_stim stim = stim_with(-1, null);
      if (x >= 0 && x < LOSS_TICKS) stim.fault[lane] = dead_fault();
      else if (x >= LOSS_TICKS && !frame_good(x))
        stim.fault[lane] = wv_lane_fault::bit_error((3 + x) % WORDS, (7 * x + 11) % 60);
      stims.push_back(stim);
    end
    foreach (stims[i]) env.queue(stims[i]);
    note($sformatf("%s: lane %0d silent from stimulus %0d, then late by %0d with every fifth frame bad",
                   name, lane, LOSS_INDEX, surplus));

    env.wait_sent(stims[LOSS_INDEX-8]);
    for (int k = 0; k < LANES; k++) begin
      expect_model(lane_at(k, 1 + READ_POINT_SKEW - skews[k]), $sformatf(
                   "lane %0d at read delay %0d before the loss, expected %0d", k,
                   env.align.read_delay(k), 1 + READ_POINT_SKEW - skews[k]));
    end

    env.wait_sent(stims[$]);
    settle();
    loss_tick = stims[LOSS_INDEX].slot.tick;

    // the frames of T to T + 2 are late against the other lanes by s, T + 3 is skipped and from
    // T + 4 the latest other lane is read with read delay 1. L is ready at the decision of a tick
    // after T + 3 exactly when its frame of the tick before is good.
    for (int i = FIRST_CHECKED; i < stims.size() - LAST_UNCHECKED; i++) begin
      int x = i - LOSS_INDEX;
      wv_tick_expect_t want;
      if (x == LOSS_TICKS) continue;
      want.tick = loss_tick + 16'(x);
      want.lane_fail = x >= 0 ? lane_mask : 8'h00;
      want.out_of_sync = x >= 1 ? lane_mask : 8'h00;
      want.used = ~want.lane_fail;
      want.stretched = 0;
      want.moved = x == LOSS_TICKS + 1;
      want.period = x == LOSS_TICKS + 1 ? 2 * WORDS - surplus : WORDS;
      want.delivered = latency_from_skews(x <= LOSS_TICKS ? READ_POINT_SKEW : latest, skews,
                                          ~want.used);
      expected.push_back(want);
      if (x > LOSS_TICKS && frame_good(x - 1)) ready_count++;
    end
    check_ticks(expected, loss_tick);
    check_no_frame(loss_tick + 16'(LOSS_TICKS), $sformatf("tick %0d (T + %0d)",
                   loss_tick + 16'(LOSS_TICKS), LOSS_TICKS));

    env.read_reg("STRETCHES", value);
    check(value == 1, $sformatf("STRETCHES %0d, expected 1", value));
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
  static wv_test_review_noisy_return test = new();
  tests.push_back(test);
end
