// lanes 0 to 6 at one skew leave one idle cycle before word 0 of tick T and send one cycle later
// from then on, so every lane in sync fails T and none is held at the decision of T. Lane 7 sends
// good frames at the same phase with tick numbers one ahead, so it is out of range whenever it is
// ready. In the first round lane 7 is ready at the decision of T, alone and refused. The seven
// lanes in sync at the start of T count against it, so the read point stays and lane 7 counts
// SKEW_ERR. In the second round lane 7 is in step until it sends nothing for T - 1 and comes back
// one ahead with T, so at the decision of T no lane is ready. In both rounds lanes 0 to 6 are late
// by 1 at the decision of T + 1 and lane 7 is out of range, so seven join by a stretch and lane 7
// counts SKEW_ERR again. Lane 7 is silent before the first round's tenth stimulus and after the
// fiftieth of both rounds, so its SKEW_ERR count is known at the end.
class wv_test_review_gap_refused extends wv_align_test;

  localparam int GAP_INDEX = 30;
  localparam int GAP = 1;
  localparam int AHEAD_FROM = 10;
  localparam int AHEAD_UNTIL = 50;
  localparam int STIMS = 70;
  localparam int FIRST_CHECKED = 8;
  localparam int LAST_UNCHECKED = 8;
  localparam int ODD_LANE = 7;
  localparam bit [7:0] ODD_MASK = 8'h80;

  function new();
    super.new("review_gap_refused");
  endfunction

  virtual task body();
    gap_round(1);
    gap_round(0);
  endtask

  // whether lane 7 sends a frame of the given stimulus, and whether that frame is one ahead
  function bit odd_sends(bit ahead_always, int i);
    if (ahead_always) return i >= AHEAD_FROM && i <= AHEAD_UNTIL;
    return i != GAP_INDEX - 1 && i <= AHEAD_UNTIL;
  endfunction

  function bit odd_ahead(bit ahead_always, int i);
    return ahead_always || i >= GAP_INDEX;
  endfunction

  task gap_round(bit ahead_always);
    int skew = env.rng.range(0, 8);
    int skews[LANES];
    int now_skews[LANES];
    int skew_events = 0;
    wv_stim stims[$];
    wv_tick_expect_t expected[$];
    wv_apb_result_t result;
    bit [15:0] gap_tick;
    bit [31:0] value;
    longint t_gap;

    foreach (skews[k]) skews[k] = skew;
    foreach (now_skews[k]) now_skews[k] = k == ODD_LANE ? skew : skew + GAP;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < STIMS; i++) begin
      wv_stim stim = stim_with(-1, null);
      if (!odd_sends(ahead_always, i)) stim.fault[ODD_LANE] = dead_fault();
      else if (odd_ahead(ahead_always, i)) stim.fault[ODD_LANE] = offset_fault(1);
      if (i == GAP_INDEX)
        for (int k = 0; k < LANES; k++) if (k != ODD_LANE) stim.fault[k] = delay_fault(GAP);
      stims.push_back(stim);
    end
    foreach (stims[i]) env.queue(stims[i]);
    note($sformatf("%s: lanes 0 to 6 at skew %0d, gap at stimulus %0d, lane 7 one ahead from %0d",
                   name, skew, GAP_INDEX, ahead_always ? AHEAD_FROM : GAP_INDEX));

    env.wait_sent(stims[GAP_INDEX-8]);
    for (int k = 0; k < LANES; k++) begin
      bit in_step = ahead_always ? k != ODD_LANE : 1;
      expect_model(in_step ? lane_at(k, 1) : !env.align.in_sync(k), $sformatf(
                   "lane %0d %s before the gap", k, in_step ? "at read delay 1" : "out of sync"));
    end

    // the read point stays up to the decision of T, so t of T is that of T - 1 plus 16
    env.wait_sent(stims[GAP_INDEX]);
    t_gap = stims[GAP_INDEX-1].slot.t_cycle + WORDS;
    env.wait_until(t_gap + 12);
    env.apb.read(env.address("STATUS"), value, result);
    check(value[1:0] == 2'd2 && value[15:8] == 8'h00, $sformatf(
          "STATUS %08h in cycle t + %0d of T, expected run with no lane in sync", value,
          result.setup - t_gap));

    env.wait_sent(stims[AHEAD_UNTIL]);
    for (int k = 0; k < LANES; k++) begin
      if (k == ODD_LANE) expect_model(!env.align.in_sync(k), "lane 7 out of sync after the gap");
      else expect_model(lane_at(k, 1), $sformatf("lane %0d at read delay 1 after the gap", k));
    end

    env.wait_sent(stims[$]);
    settle();
    gap_tick = stims[GAP_INDEX].slot.tick;

    // T and T + 1 fail on every lane and T + 2 comes after a stretch by 1
    for (int i = FIRST_CHECKED; i < stims.size() - LAST_UNCHECKED; i++) begin
      int x = i - GAP_INDEX;
      wv_tick_expect_t want;
      wv_slot slot;
      bit refused;
      want.tick = gap_tick + 16'(x);
      if (ahead_always) begin
        want.lane_fail = x == 0 || x == 1 ? 8'hFF : ODD_MASK;
        want.out_of_sync = x == 1 ? 8'hFF : ODD_MASK;
      end else begin
        want.lane_fail = x == 0 || x == 1 ? 8'hFF : (x == -1 || x >= 2 ? ODD_MASK : 8'h00);
        want.out_of_sync = x == 1 ? 8'hFF : (x == 0 || x >= 2 ? ODD_MASK : 8'h00);
      end
      want.stretched = x == 2;
      want.period = x == 2 ? WORDS + GAP : WORDS;
      want.used = ~want.lane_fail;
      want.moved = 0;
      if (want.used == 0) want.delivered = UNKNOWN;
      else if (x < 0) want.delivered = latency_from_skews(skew, skews, ~want.used);
      else want.delivered = latency_from_skews(skew + GAP, now_skews, ~want.used);
      expected.push_back(want);

      // lane 7 is ready at a decision with its frame of the tick before, and refused there
      refused = odd_sends(ahead_always, i - 1) && odd_ahead(ahead_always, i - 1);
      slot = env.slot_of_tick(want.tick);
      if (slot != null)
        expect_model(slot.skew_event == (refused ? ODD_MASK : 8'h00), $sformatf(
                     "tick %0d (T %s %0d): skew events %08b, expected %08b", want.tick,
                     x < 0 ? "-" : "+", x < 0 ? -x : x, slot.skew_event,
                     refused ? ODD_MASK : 8'h00));
    end
    check_ticks(expected, gap_tick);

    // lane 7 is refused at every decision read while it is ready, and it is ready at the
    // decision after each of its frames one ahead
    for (int i = 1; i < stims.size(); i++) begin
      if (!odd_sends(ahead_always, i - 1) || !odd_ahead(ahead_always, i - 1)) continue;
      skew_events++;
    end
    for (int k = 0; k < LANES; k++) begin
      if (k != ODD_LANE) check_lane_counters(k, 0, 1, 1, 0, "at the end");
      else if (ahead_always) check_lane_counters(k, 0, 0, 0, skew_events, "at the end");
      else check_lane_counters(k, 0, 1, 1, skew_events, "at the end");
    end
    env.read_reg("STRETCHES", value);
    check(value == 1, $sformatf("STRETCHES %0d, expected 1", value));
    expect_model(env.align.restarts == 0 && env.align.starts == 1 &&
                 env.align.stretches == 1 && env.align.stretch_sizes[0] == GAP &&
                 env.align.skips == 0, "one stretch by the gap, no return to idle");
    expect_model(env.align.refusals[ODD_LANE] == skew_events, $sformatf(
                 "lane 7 refused %0d times, expected %0d", env.align.refusals[ODD_LANE],
                 skew_events));
    end_run();
  endtask
endclass

initial begin
  static wv_test_review_gap_refused test = new();
  tests.push_back(test);
end
