// the read-point lane leaves one idle cycle before a frame and stays a cycle later: it fails that
// tick, waits while late, and joins by a stretch of 1 once its run length reaches 16, with a frame
// for every tick
class wv_test_read_point_gap extends wv_align_test;

  localparam int GAP_LANE = 1;
  localparam int GAP_INDEX = 30;
  localparam int TICKS_AFTER = 240;
  localparam int RUN_FULL = 16;
  localparam int FIRST_CHECKED = 12;
  localparam int LAST_CHECKED = GAP_INDEX + 200;

  // summary field of jet word 3, and the output flags
  localparam int LANE_FAIL_LOW = 32;
  localparam int OUT_OF_SYNC_LOW = 40;
  localparam int SUMMARY_STRETCHED = 58;
  localparam int SUMMARY_MOVED = 59;
  localparam int FLAG_STRETCHED = 2;
  localparam int FLAG_MOVED = 4;

  string counter_names[4] = '{"CRC_ERR", "FRAMING_ERR", "SLIP", "SKEW_ERR"};

  function new();
    super.new("read_point_gap");
  endfunction

  // CRC_ERR, FRAMING_ERR, SLIP and SKEW_ERR of a lane against the counts expected
  task check_lane_counters(int lane, int expected[4], string when);
    bit [31:0] value;
    foreach (counter_names[i]) begin
      env.read_reg(counter_names[i], value, lane);
      check(value == expected[i], $sformatf("%s[%0d] %0d %s, expected %0d", counter_names[i], lane,
                                            value, when, expected[i]));
    end
  endtask

  virtual task body();
    int skews[LANES] = '{2, 5, 2, 1, 3, 2, 0, 0};
    wv_stim stims[$];
    wv_lane_fault fault = new();
    bit [15:0] gap_tick;
    bit [15:0] return_tick;
    int frame_count[bit [15:0]];
    int frame_of[bit [15:0]];
    int none[4] = '{0, 0, 0, 0};
    int framing_slip[4] = '{0, 1, 1, 0};
    bit [31:0] value;

    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < GAP_INDEX + TICKS_AFTER; i++) stims.push_back(stim_with(-1, null));
    fault.skew = skews[GAP_LANE] + 1;
    stims[GAP_INDEX].fault[GAP_LANE] = fault;
    foreach (stims[i]) env.queue(stims[i]);

    // lane 1 holds the read point at read delay 1 with every other lane at 3 or more
    env.wait_sent(stims[GAP_INDEX-8]);
    expect_model(lane_at(GAP_LANE, 1), "lane 1 at read delay 1 before the gap");
    for (int k = 0; k < LANES; k++) begin
      if (k == GAP_LANE) continue;
      expect_model(env.align.in_sync(k) && env.align.read_delay(k) >= 3, $sformatf(
                   "lane %0d at read delay %0d before the gap", k, env.align.read_delay(k)));
    end
    for (int k = 0; k < LANES; k++) check_lane_counters(k, none, "before the gap");

    // its run length restarts at 1 with the frame of T and is 16 with that of T + 15, which is
    // the frame that makes it ready at the decision of T + 16, so it joins at row 0 of T + 17
    env.wait_sent(stims[GAP_INDEX]);
    gap_tick = stims[GAP_INDEX].slot.tick;
    return_tick = gap_tick + 16'(RUN_FULL + 1);
    note($sformatf("read_point_gap: gap before tick %0d, lane 1 expected back in tick %0d",
                   gap_tick, return_tick));

    // counters once every event of the case is counted
    env.wait_sent(stims[GAP_INDEX+RUN_FULL+24]);
    for (int k = 0; k < LANES; k++) begin
      if (k == GAP_LANE) check_lane_counters(k, framing_slip, "after the return");
      else check_lane_counters(k, none, "after the return");
    end
    env.read_reg("STRETCHES", value);
    check(value == 1, $sformatf("STRETCHES %0d, expected 1", value));

    env.wait_sent(stims[$]);
    settle();
    expect_model(env.align.slips[GAP_LANE] == 1 && slips() == 1, "lane 1 slipped once");
    expect_model(env.align.waits[GAP_LANE] == RUN_FULL - 1, $sformatf(
                 "lane 1 waited at %0d decisions", env.align.waits[GAP_LANE]));
    expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == 1 &&
                 env.align.skips == 0, "one stretch by 1 and no skip");
    expect_model(lane_at(GAP_LANE, 1), "lane 1 back at read delay 1");

    // what the global trigger got, tick by tick
    foreach (env.gt.received_frames[i]) begin
      wv_frame frame = env.gt.received_frames[i];
      bit [15:0] tick = frame.tick();
      bit [11:0] flags = frame.flags();
      frame_count[tick] = frame_count.exists(tick) ? frame_count[tick] + 1 : 1;
      frame_of[tick] = i;
      check(!flags[FLAG_MOVED] && !frame.data[3][SUMMARY_MOVED], $sformatf(
            "frame of tick %0d carries the moved flag", tick));
    end
    for (int i = FIRST_CHECKED; i <= LAST_CHECKED; i++) begin
      bit [15:0] tick = stims[i].slot.tick;
      int offset = int'($signed(tick - gap_tick));
      wv_frame frame;
      bit [11:0] flags;
      bit [7:0] lane_fail;
      bit [7:0] out_of_sync;
      bit fails;
      bit out;
      check(frame_count.exists(tick) && frame_count[tick] == 1, $sformatf(
            "tick %0d (%0d after T): %0d frames, expected 1", tick, offset,
            frame_count.exists(tick) ? frame_count[tick] : 0));
      if (!frame_of.exists(tick)) continue;
      frame = env.gt.received_frames[frame_of[tick]];
      flags = frame.flags();
      lane_fail = frame.data[3][LANE_FAIL_LOW+:8];
      out_of_sync = frame.data[3][OUT_OF_SYNC_LOW+:8];
      fails = offset >= 0 && offset < RUN_FULL + 1;
      out = offset >= 1 && offset < RUN_FULL + 1;
      check(lane_fail == {6'h0, fails, 1'b0} && out_of_sync == {6'h0, out, 1'b0}, $sformatf(
            "tick %0d (%0d after T): lane fail %08b, out of sync %08b, expected lane 1 %0d and %0d",
            tick, offset, lane_fail, out_of_sync, fails, out));
      check(flags[FLAG_STRETCHED] == (tick == return_tick) &&
            frame.data[3][SUMMARY_STRETCHED] == flags[FLAG_STRETCHED], $sformatf(
            "tick %0d (%0d after T): stretched flag %0d, summary bit %0d", tick, offset,
            flags[FLAG_STRETCHED], frame.data[3][SUMMARY_STRETCHED]));
      if (frame_of.exists(tick - 16'd1)) begin
        longint period = env.gt.received_starts[frame_of[tick]] -
            env.gt.received_starts[frame_of[tick-16'd1]];
        check(period == (tick == return_tick ? WORDS + 1 : WORDS), $sformatf(
              "tick %0d (%0d after T): %0d cycles after the frame before", tick, offset, period));
      end
    end
    end_run();
  endtask
endclass

initial begin
  static wv_test_read_point_gap test = new();
  tests.push_back(test);
end
