// every lane at one skew leaves one idle cycle before word 0 of tick T and sends one cycle later
// from then on. Every lane fails T and no lane is held at the decisions of T and T + 1, so the
// lanes, ready and late by 1 at the decision of T + 1, send the aligner back to start-up, which
// takes the frames of T + 1. T + 2 and T + 3 get no frame.
class wv_test_review_gap_all extends wv_align_test;

  localparam int GAP_INDEX = 30;
  localparam int TICKS_AFTER = 40;
  localparam int FIRST_CHECKED = 12;
  localparam int LAST_UNCHECKED = 8;
  localparam int SKEW = 3;
  localparam int SLOT_WAIT = 4 * WORDS;

  function new();
    super.new("review_gap_all");
  endfunction

  virtual task body();
    int skews[LANES];
    wv_stim stims[$];
    wv_tick_expect_t expected[$];
    wv_slot after_slot;
    wv_apb_result_t result;
    bit [15:0] gap_tick;
    bit [31:0] value;
    longint t_after;
    int first_good;
    int collect_from;
    int first_read;
    int first_row0;

    foreach (skews[k]) skews[k] = SKEW;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < GAP_INDEX + TICKS_AFTER; i++) stims.push_back(stim_with(-1, null));
    stims[GAP_INDEX].delay = 1;
    foreach (stims[i]) env.queue(stims[i]);

    // start-up after T + 1, counted from t of T + 1: f is word 15 of the frames of T + 1, which
    // every lane sends one cycle after t. Collect starts at f + 3, the first tick read is the
    // first whose word 0 is due 24 cycles or more after f, and its row 0 is read two cycles after
    // that word 0.
    first_good = 1;
    collect_from = first_good + 3;
    first_read = 2;
    first_row0 = first_good + 1;
    while (first_row0 < first_good + 24) begin
      first_read++;
      first_row0 += WORDS;
    end
    first_row0 += 2;
    note($sformatf("%s: start-up on the frames of T + 1, T + %0d read first, row 0 at t + %0d", name,
                   first_read, first_row0));

    env.wait_sent(stims[GAP_INDEX-8]);
    for (int k = 0; k < LANES; k++)
      expect_model(lane_at(k, 1), $sformatf("lane %0d at read delay 1 before the gap", k));

    // out of run once T + 1 is read, and in run again with every lane from the first tick read
    env.wait_sent(stims[GAP_INDEX]);
    gap_tick = stims[GAP_INDEX].slot.tick;
    for (int i = 0; i < SLOT_WAIT && after_slot == null; i++) begin
      env.wait_cycles(1);
      after_slot = env.slot_of_tick(gap_tick + 16'd1);
    end
    check(after_slot != null, "tick T + 1 never read");
    if (after_slot != null) begin
      t_after = after_slot.t_cycle;
      env.wait_until(t_after + collect_from + 8);
      env.apb.read(env.address("STATUS"), value, result);
      check(result.setup >= t_after + collect_from && result.setup < t_after + first_row0 &&
            value[1:0] == 2'd1 && value[15:8] == 8'h00, $sformatf(
            "STATUS %08h in cycle t + %0d of T + 1, expected collect with no lane in sync", value,
            result.setup - t_after));
      env.wait_until(t_after + first_row0 + 4);
      env.apb.read(env.address("STATUS"), value, result);
      check(value[1:0] == 2'd2 && value[15:8] == 8'hFF, $sformatf(
            "STATUS %08h in cycle t + %0d of T + 1, expected run with every lane in sync", value,
            result.setup - t_after));
      expect_model(env.align.first_tick == gap_tick + 16'(first_read) &&
                   env.align.first_row0 == t_after + first_row0, $sformatf(
                   "start-up reads tick %0d first with row 0 in cycle %0d, expected %0d in %0d",
                   env.align.first_tick, env.align.first_row0, gap_tick + 16'(first_read),
                   t_after + first_row0));
    end

    env.wait_sent(stims[$]);
    settle();
    for (int i = FIRST_CHECKED; i < stims.size() - LAST_UNCHECKED; i++) begin
      int x = i - GAP_INDEX;
      wv_tick_expect_t want;
      if (x > 1 && x < first_read) continue;
      want.tick = gap_tick + 16'(x);
      want.lane_fail = x == 0 || x == 1 ? 8'hFF : 8'h00;
      want.out_of_sync = x == 1 ? 8'hFF : 8'h00;
      want.used = ~want.lane_fail;
      want.stretched = 0;
      want.moved = 0;
      want.period = x == first_read ? first_row0 + 13 : WORDS;
      want.delivered = want.used == 0 ? UNKNOWN : latency_from_skews(SKEW, skews, ~want.used);
      expected.push_back(want);
    end
    check_ticks(expected, gap_tick);
    for (int x = 2; x < first_read; x++)
      check_no_frame(gap_tick + 16'(x), $sformatf("tick %0d (T + %0d)", gap_tick + 16'(x), x));

    for (int k = 0; k < LANES; k++) check_lane_counters(k, 0, 1, 1, 0, "at the end");
    env.read_reg("STRETCHES", value);
    check(value == 0, $sformatf("STRETCHES %0d, expected 0", value));
    expect_model(env.align.restarts == 1 && env.align.starts == 2,
                 "one return to idle and a second start-up");
    expect_model(env.align.stretches == 0 && env.align.skips == 0, "no stretch and no skip");
    for (int k = 0; k < LANES; k++) begin
      expect_model(env.align.slips[k] == 1 && env.align.joins[k] == 2, $sformatf(
                   "lane %0d slipped once and joined at both start-ups", k));
      expect_model(lane_at(k, 1), $sformatf("lane %0d at read delay 1 at the end", k));
    end
    end_run();
  endtask
endclass

initial begin
  static wv_test_review_gap_all test = new();
  tests.push_back(test);
end
