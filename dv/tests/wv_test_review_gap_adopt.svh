// the read-point lane sends no frame for tick T and its frame of T + 1 on time, and every lane
// jumps to a new tick number from T + 2 on. The decision of T + 1 finds no good frame of the lane
// and the one of T + 2 adopts the new number and judges no lane, so the read point skips T + 3.
// The lane is then out of sync in both ticks read before every later decision, so it takes the
// read point back by a stretch only at the first decision at which its run length is 16.
class wv_test_review_gap_adopt extends wv_align_test;

  localparam int GAP_LANE = 1;
  localparam int GAP_INDEX = 30;
  localparam int JUMP_INDEX = GAP_INDEX + 2;
  localparam int TICKS_AFTER = 40;
  localparam int FIRST_CHECKED = 12;
  localparam int LAST_UNCHECKED = 8;
  localparam int SUMMARY_ADOPTED = 57;
  localparam int FLAG_ADOPTED = 1;

  // the jump sets the run length of the frame of T + 2 to 1, so the frame of T + 17 is the first
  // with 16. It makes the lane ready at the decision of T + 18, and the lane joins at row 0 of
  // T + 19.
  localparam int RUN_FIRST = 2;
  localparam int REJOIN = RUN_FIRST + 15 + 2;

  function new();
    super.new("review_gap_adopt");
  endfunction

  virtual task body();
    int skews[LANES] = '{2, 5, 2, 1, 3, 2, 0, 0};
    bit [7:0] gap_mask = 8'(1 << GAP_LANE);
    wv_stim stims[$];
    wv_tick_expect_t before_jump[$];
    wv_tick_expect_t after_jump[$];
    bit adopted[bit [15:0]];
    wv_slot slot;
    bit [15:0] first;
    bit [15:0] gap_tick;
    bit [15:0] jump_tick;
    bit [31:0] value;
    int latest = 0;
    int latest_lane = -1;
    int surplus;
    int stretch;

    // surplus of the decisions of T to T + 2, and the latest other lane, read after the skip
    for (int k = 0; k < LANES; k++) begin
      if (k == GAP_LANE) continue;
      if (latest_lane < 0 || skews[k] > latest) begin
        latest = skews[k];
        latest_lane = k;
      end
    end
    surplus = skews[GAP_LANE] - latest;

    // at the decision of T + 4 and later the newest good frame of the lane is at its old phase,
    // late by the surplus against the moved read point
    stretch = surplus;

    // the new numbering stays clear of every number the run sends before the jump
    begin_run(skews);
    first = 16'(env.rng.below(65536));
    jump_tick = first + 16'(2 * (GAP_INDEX + TICKS_AFTER) + env.rng.below(1024));
    env.start_traffic(first);
    for (int i = 0; i < GAP_INDEX + TICKS_AFTER; i++) begin
      wv_stim stim = stim_with(-1, null);
      if (i >= JUMP_INDEX) begin
        stim.tick_given = 1;
        stim.tick = jump_tick + 16'(i - JUMP_INDEX);
      end
      stims.push_back(stim);
    end
    stims[GAP_INDEX].fault[GAP_LANE] = dead_fault();
    foreach (stims[i]) env.queue(stims[i]);
    note($sformatf("%s: lane %0d sends no frame of T, tick numbers from %0d after T + 1, surplus %0d, stretch %0d",
                   name, GAP_LANE, jump_tick, surplus, stretch));

    env.wait_sent(stims[GAP_INDEX-8]);
    for (int k = 0; k < LANES; k++) begin
      expect_model(lane_at(k, 1 + skews[GAP_LANE] - skews[k]), $sformatf(
                   "lane %0d at read delay %0d before the gap, expected %0d", k,
                   env.align.read_delay(k), 1 + skews[GAP_LANE] - skews[k]));
    end

    env.wait_sent(stims[$]);
    settle();
    gap_tick = stims[GAP_INDEX].slot.tick;
    for (int i = FIRST_CHECKED; i < stims.size() - LAST_UNCHECKED; i++) begin
      int x = i - GAP_INDEX;
      int read_point_skew = x >= 4 && x < REJOIN ? latest : skews[GAP_LANE];
      wv_tick_expect_t want;
      if (x == 3) continue;
      want.tick = x < 2 ? gap_tick + 16'(x) : jump_tick + 16'(x - 2);
      want.lane_fail = x >= 0 && x < REJOIN ? gap_mask : 8'h00;
      want.out_of_sync = x >= 1 && x < REJOIN ? gap_mask : 8'h00;
      want.used = ~want.lane_fail;
      want.stretched = x == REJOIN;
      want.moved = x == 4;
      want.period = x == 4 ? 2 * WORDS - surplus : x == REJOIN ? WORDS + stretch : WORDS;
      want.delivered = latency_from_skews(read_point_skew, skews, ~want.used);
      if (x < 2) before_jump.push_back(want);
      else after_jump.push_back(want);
      adopted[want.tick] = x == 2;
    end

    // the ticks after the jump are named from T as the aligner numbers them after the adoption
    check_ticks(before_jump, gap_tick);
    check_ticks(after_jump, jump_tick - 16'd2);
    check_no_frame(jump_tick + 16'd1, $sformatf("tick %0d (T + 3)", jump_tick + 16'd1));
    for (int x = 2; x <= 3; x++)
      check_no_frame(gap_tick + 16'(x), $sformatf("tick %0d (T + %0d before the jump)",
                                                  gap_tick + 16'(x), x));

    // the adopted flag, in the summary and in the output flags
    for (int i = run_frames; i < env.gt.received_frames.size(); i++) begin
      wv_frame frame = env.gt.received_frames[i];
      bit [15:0] tick = frame.tick();
      bit [11:0] flags = frame.flags();
      if (!adopted.exists(tick)) continue;
      check(flags[FLAG_ADOPTED] == adopted[tick] && frame.data[3][SUMMARY_ADOPTED] == adopted[tick],
            $sformatf("tick %0d: adopted flag %0d and bit %0d, expected %0d", tick,
                      flags[FLAG_ADOPTED], frame.data[3][SUMMARY_ADOPTED], adopted[tick]));
      slot = env.slot_of_tick(tick);
      expect_model(slot != null && slot.adopted == adopted[tick], $sformatf(
                   "tick %0d adopted by the model as expected", tick));
    end

    // read delays of the moved and the stretched read point
    slot = env.slot_of_tick(jump_tick + 16'd2);
    expect_model(slot != null && slot.delay[latest_lane] == 1, $sformatf(
                 "lane %0d at read delay 1 after the skip", latest_lane));
    slot = env.slot_of_tick(jump_tick + 16'(REJOIN - 2));
    expect_model(slot != null && slot.delay[GAP_LANE] == 1, "lane 1 back at read delay 1");

    for (int k = 0; k < LANES; k++) begin
      if (k == GAP_LANE) check_lane_counters(k, 0, 1, 1, 0, "at the end");
      else check_lane_counters(k, 0, 0, 0, 0, "at the end");
    end
    env.read_reg("STRETCHES", value);
    check(value == 2, $sformatf("STRETCHES %0d, expected 2", value));
    env.read_reg("ADOPTIONS", value);
    check(value == 1, $sformatf("ADOPTIONS %0d, expected 1", value));
    expect_model(env.align.adoptions == 1, "one adoption");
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
  static wv_test_review_gap_adopt test = new();
  tests.push_back(test);
end
