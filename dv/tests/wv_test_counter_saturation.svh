// one lane fails its CRC and every lane jumps its tick number by two in every tick, until CRC_ERR
// and ADOPTIONS have saturated, then for some ticks more
class wv_test_counter_saturation extends wv_test;

  localparam int COUNT_MAX = 65535;
  localparam int EXTRA_EVENTS = 8;
  localparam int EVENT_OFFSET = 3;
  localparam int READ_OFFSET = 10;
  localparam int PRUNE_AGE = 256;
  localparam int CLEAN_TICKS = 8;

  int lane;
  bit feeding;
  bit [15:0] next_tick;
  int unsigned pruned_crc;
  int unsigned pruned_adoptions;
  int unsigned stray_events;

  function new();
    super.new("counter_saturation");
    max_cycles = 1_200_000;
  endfunction

  function wv_stim stim_for(bit faulty);
    wv_stim stim = new();
    if (faulty) begin
      stim.fault[lane] =
          wv_lane_fault::bit_error(env.rng.range(0, WORDS - 1), env.rng.range(0, 59));
      next_tick += 16'd1;
    end
    stim.tick_given = 1;
    stim.tick = next_tick;
    next_tick += 16'd1;
    return stim;
  endfunction

  // a run this long would hold every tick's slot, so old slots leave the model's history once
  // their events have been counted here
  function void prune(longint limit);
    while (env.model.done.size() > 0 && env.model.done[0].finished &&
           env.model.done[0].t_cycle + EVENT_OFFSET < limit) begin
      wv_slot slot = env.model.done.pop_front();
      if (slot.crc_event[lane]) pruned_crc++;
      if (slot.adopted) pruned_adoptions++;
      if ((slot.crc_event & ~(8'(1) << lane)) != 0 || slot.framing_event != 0 ||
          slot.slip_event != 0 || slot.skew_event != 0 || slot.stretch_event)
        stray_events++;
    end
  endfunction

  // events counted by the end of the given cycle
  function int unsigned events_by(longint cycle, bit adoptions);
    int unsigned count = adoptions ? pruned_adoptions : pruned_crc;
    foreach (env.model.done[i]) begin
      wv_slot slot = env.model.done[i];
      if (slot.finished && slot.t_cycle + EVENT_OFFSET <= cycle &&
          (adoptions ? slot.adopted : slot.crc_event[lane]))
        count++;
    end
    return count;
  endfunction

  // sixteen ticks at a time, then tick by tick near the target
  task run_until(int unsigned events);
    int unsigned count = events_by(env.now() - 1, 0);
    while (count < events) begin
      env.wait_cycles(events - count > 2 * WORDS ? WORDS * WORDS : WORDS);
      prune(env.now() - PRUNE_AGE);
      count = events_by(env.now() - 1, 0);
    end
  endtask

  // reads with setup cycles t + 10 and t + 12 of a tick, away from every count
  task expect_counts(int unsigned events, string when);
    longint setup;
    int unsigned expected;
    bit [31:0] value;
    run_until(events);
    setup = env.align.current.t_cycle + READ_OFFSET;
    while (setup < env.now()) setup += WORDS;
    env.wait_until(setup);
    expected = events_by(env.now() - 1, 0);
    if (expected > COUNT_MAX) expected = COUNT_MAX;
    env.read_reg("CRC_ERR", value, lane);
    check(value == expected, $sformatf(
          "%s: CRC_ERR[%0d] %0d, expected %0d", when, lane, value, expected));
    note($sformatf("%s: CRC_ERR[%0d] reads %0d", when, lane, value));
    expected = events_by(env.now() - 1, 1);
    if (expected > COUNT_MAX) expected = COUNT_MAX;
    env.read_reg("ADOPTIONS", value);
    check(value == expected, $sformatf("%s: ADOPTIONS %0d, expected %0d", when, value, expected));
    note($sformatf("%s: ADOPTIONS reads %0d", when, value));
  endtask

  virtual task body();
    longint started;
    wv_stim clean[$];
    lane = env.rng.below(LANES);
    next_tick = 16'(env.rng.below(65536));
    env.fill = env.FILL_ZERO;

    // clean ticks first, so the lane takes part in start-up; a lane in sync that fails its CRC
    // stays in sync
    for (int i = 0; i < CLEAN_TICKS; i++) begin
      wv_stim stim = stim_for(0);
      clean.push_back(stim);
      env.queue(stim);
    end
    env.start_traffic(next_tick);
    started = env.now();
    feeding = 1;
    fork
      while (feeding) begin
        while (env.stims.size() < 2) env.queue(stim_for(1));
        env.wait_cycles(WORDS);
      end
    join_none
    env.wait_sent(clean[$]);
    check(env.align.state == env.align.RUN && env.align.in_sync(lane), $sformatf(
          "scenario did not happen: lane %0d not in sync after %0d clean ticks", lane, CLEAN_TICKS
          ));

    expect_counts(1000, "early");
    expect_counts(COUNT_MAX - 2, "two events before saturation");
    expect_counts(COUNT_MAX, "at saturation");
    expect_counts(COUNT_MAX + 1, "one event past saturation");
    expect_counts(COUNT_MAX + EXTRA_EVENTS, "held at saturation");
    note($sformatf("saturated over %0d cycles", env.now() - started));
    check(stray_events == 0, $sformatf(
          "scenario did not happen: %0d ticks with other events", stray_events));
    check(events_by(env.now() - 1, 1) == events_by(env.now() - 1, 0), $sformatf(
          "scenario did not happen: %0d adoptions and %0d CRC errors",
          events_by(
              env.now() - 1, 1
          ),
          events_by(
              env.now() - 1, 0
          )
          ));

    feeding = 0;
    env.drain();
    for (int k = 0; k < LANES; k++) begin
      if (k != lane) env.check_counter("CRC_ERR", k);
      env.check_counter("FRAMING_ERR", k);
      env.check_counter("SLIP", k);
      env.check_counter("SKEW_ERR", k);
    end
    env.check_counter("STRETCHES", -1);
    env.check_counter("FRAMES_SENT", -1);
  endtask
endclass

initial begin
  static wv_test_counter_saturation test = new();
  tests.push_back(test);
end
