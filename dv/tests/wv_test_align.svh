virtual class wv_align_test extends wv_test;
  wv_coef_set set;
  int run_frames;

  // summary field of jet word 3, and the output flags
  localparam int LANE_FAIL_LOW = 32;
  localparam int OUT_OF_SYNC_LOW = 40;
  localparam int SUMMARY_STRETCHED = 58;
  localparam int SUMMARY_MOVED = 59;
  localparam int FLAG_STRETCHED = 2;
  localparam int FLAG_MOVED = 4;

  function new(string name);
    super.new(name);
  endfunction

  task begin_run(int skews[LANES]);
    string text = "";
    foreach (skews[k]) text = {text, $sformatf(" %0d", skews[k])};
    note($sformatf("%s: lane skews%s", name, text));
    env.reset_dut(3);
    foreach (skews[k]) env.skew[k] = skews[k];
    if (set == null) begin
      set = new();
      set.fill_physical(env.rng);
    end
    env.configure(set);
    env.fill = env.FILL_SPARSE;
    clear_statistics();
    run_frames = env.gt.received_frames.size();
  endtask

  function void clear_statistics();
    wv_align align = env.align;
    align.stretches = 0;
    align.stretch_sizes.delete();
    align.skips = 0;
    align.skip_sizes.delete();
    align.restarts = 0;
    align.adoptions = 0;
    align.starts = 0;
    align.join_delays.delete();
    foreach (align.refusals[k]) begin
      align.refusals[k] = 0;
      align.slips[k] = 0;
      align.joins[k] = 0;
      align.waits[k] = 0;
    end
  endfunction

  function int slips();
    int total = 0;
    foreach (env.align.slips[k]) total += env.align.slips[k];
    return total;
  endfunction

  function int refusals();
    int total = 0;
    foreach (env.align.refusals[k]) total += env.align.refusals[k];
    return total;
  endfunction

  function wv_stim stim_with(int lane, wv_lane_fault fault);
    wv_stim stim = new();
    if (lane >= 0) stim.fault[lane] = fault;
    return stim;
  endfunction

  function wv_lane_fault offset_fault(int offset);
    wv_lane_fault fault = new();
    fault.tick_offset = offset;
    return fault;
  endfunction

  function wv_lane_fault delay_fault(int delay);
    wv_lane_fault fault = new();
    fault.delay = delay;
    return fault;
  endfunction

  function wv_lane_fault dead_fault();
    wv_lane_fault fault = new();
    fault.dead = 1;
    return fault;
  endfunction

  // queue the ticks and wait until the last one is on its way
  task play(wv_stim stims[$]);
    foreach (stims[i]) env.queue(stims[i]);
    env.wait_sent(stims[$]);
  endtask

  // a few plain ticks after the test's own, so the model state can be looked at
  task settle();
    env.wait_cycles(4 * WORDS);
  endtask

  task end_run();
    env.check_counters();
    check(env.model.frames_checked > 2, "no frames checked");
    env.drain();
  endtask

  // the scenario that a test sets up must really happen in the model
  function void expect_model(bit ok, string what);
    check(ok, $sformatf("scenario did not happen: %s", what));
  endfunction

  function bit lane_at(int lane, int delay);
    return env.align.in_sync(lane) && env.align.read_delay(lane) == delay;
  endfunction

  // CRC_ERR, FRAMING_ERR, SLIP and SKEW_ERR of a lane
  task check_lane_counters(int lane, int crc, int framing, int slip, int skew, string when);
    string names[4] = '{"CRC_ERR", "FRAMING_ERR", "SLIP", "SKEW_ERR"};
    int expected[4];
    bit [31:0] value;
    expected = '{crc, framing, slip, skew};
    foreach (names[i]) begin
      env.read_reg(names[i], value, lane);
      check(value == expected[i], $sformatf(
            "%s[%0d] %0d %s, expected %0d", names[i], lane, value, when, expected[i]));
    end
  endtask

  // latency from the words used when the read-point lane sits at the given skew and every lane
  // at static skew: word 0 of the frame leaves 22 cycles after the read-point lane presents word
  // 15, which is later than the latest lane that delivered by the difference of their skews
  function int latency_from_skews(int read_point_skew, int skews[LANES], bit [7:0] left_out);
    int latest = -1;
    foreach (skews[k]) if (!left_out[k] && skews[k] > latest) latest = skews[k];
    return latest < 0 ? UNKNOWN : LATENCY + read_point_skew - latest;
  endfunction

  // a tick that must not be read: no frame of the run carries its number, and the model read none
  function void check_no_frame(bit [15:0] tick, string label);
    int frames = 0;
    for (int i = run_frames; i < env.gt.received_frames.size(); i++)
      if (env.gt.received_frames[i].tick() == tick) frames++;
    expect_model(env.slot_of_tick(tick) == null, $sformatf("%s not read by the model", label));
    check(frames == 0, $sformatf("%s: %0d frames, expected none", label, frames));
  endfunction

  // the frames of the run against what the test expects of each listed tick, and the model's
  // reading of the same ticks; the first tick given is named T in the messages
  function void check_ticks(wv_tick_expect_t expected[$], bit [15:0] reference);
    int count[bit [15:0]];
    int frame_of[bit [15:0]];
    for (int i = run_frames; i < env.gt.received_frames.size(); i++) begin
      bit [15:0] tick = env.gt.received_frames[i].tick();
      count[tick] = count.exists(tick) ? count[tick] + 1 : 1;
      frame_of[tick] = i;
    end
    foreach (expected[n]) begin
      wv_tick_expect_t want = expected[n];
      int offset = int'($signed(want.tick - reference));
      string label = $sformatf("tick %0d (T %s %0d)", want.tick, offset < 0 ? "-" : "+",
                               offset < 0 ? -offset : offset);
      int frames = count.exists(want.tick) ? count[want.tick] : 0;
      wv_slot slot = env.slot_of_tick(want.tick);
      wv_frame frame;
      bit [11:0] flags;
      bit [7:0] lane_fail;
      bit [7:0] out_of_sync;
      longint start;

      // the model must read the tick as the specification has it
      expect_model(slot != null && slot.lane_fail == want.lane_fail &&
                   slot.out_of_sync == want.out_of_sync && slot.stretched == want.stretched &&
                   slot.moved == want.moved, $sformatf("%s read by the model as expected", label));
      if (slot != null && want.delivered != UNKNOWN && want.used == ~want.lane_fail)
        expect_model(slot.t_cycle + LATENCY - slot.last_delivered == want.delivered, $sformatf(
                     "%s: model frame %0d cycles after the words used, expected %0d", label,
                     slot.t_cycle + LATENCY - slot.last_delivered, want.delivered));

      check(frames == 1, $sformatf("%s: %0d frames, expected 1", label, frames));
      if (frames == 0) continue;
      frame = env.gt.received_frames[frame_of[want.tick]];
      start = env.gt.received_starts[frame_of[want.tick]];
      flags = frame.flags();
      lane_fail = frame.data[3][LANE_FAIL_LOW+:8];
      out_of_sync = frame.data[3][OUT_OF_SYNC_LOW+:8];
      check(lane_fail == want.lane_fail && out_of_sync == want.out_of_sync, $sformatf(
            "%s: lane fail %08b, out of sync %08b, expected %08b and %08b", label, lane_fail,
            out_of_sync, want.lane_fail, want.out_of_sync));
      check(flags[FLAG_STRETCHED] == want.stretched &&
            frame.data[3][SUMMARY_STRETCHED] == want.stretched &&
            flags[FLAG_MOVED] == want.moved && frame.data[3][SUMMARY_MOVED] == want.moved,
            $sformatf("%s: stretched flag %0d and bit %0d, moved flag %0d and bit %0d, expected %0d and %0d",
                      label, flags[FLAG_STRETCHED], frame.data[3][SUMMARY_STRETCHED],
                      flags[FLAG_MOVED], frame.data[3][SUMMARY_MOVED], want.stretched,
                      want.moved));
      if (frame_of[want.tick] > run_frames) begin
        longint period = start - env.gt.received_starts[frame_of[want.tick]-1];
        check(period == want.period, $sformatf(
              "%s: %0d cycles after the frame before, expected %0d", label, period, want.period));
      end
      if (want.delivered != UNKNOWN) begin
        longint delivered = env.latency_from_words(want.tick, start, ~want.used);
        check(delivered == want.delivered, $sformatf(
              "%s: frame %s cycles after the last word 15 of the lanes that delivered it, expected %0d",
              label, delivered == UNKNOWN ? "unknown" : $sformatf("%0d", delivered),
              want.delivered));
      end
    end
  endfunction
endclass

// start-up without lane 7, a jump of every lane, and a jump without lane 0
class wv_test_align_cases extends wv_align_test;
  function new();
    super.new("align_cases");
  endfunction

  virtual task body();
    int skews[LANES];
    wv_stim stims[$];
    bit [15:0] first;

    // lane 7 a tick ahead at start-up: the other seven start and lane 7 is refused until it falls in step
    foreach (skews[k]) skews[k] = env.rng.range(0, 4);
    skews[7] = 0;
    begin_run(skews);
    first = 16'(env.rng.below(65536));
    env.start_traffic(first);
    stims.delete();
    for (int i = 0; i < 14; i++) stims.push_back(stim_with(7, offset_fault(1)));
    for (int i = 0; i < 8; i++) stims.push_back(stim_with(-1, null));
    play(stims);
    settle();
    expect_model(env.align.starts == 1 && env.align.refusals[7] >= 3 && slips() == 0,
                 "lane 7 left out and refused");
    expect_model(env.align.in_sync(7), "lane 7 back in step");
    end_run();

    // every lane jumps from N to N+2: adopted, no frame lost
    foreach (skews[k]) skews[k] = env.rng.range(0, 8);
    begin_run(skews);
    first = 16'(env.rng.below(65536));
    env.start_traffic(first);
    stims.delete();
    for (int i = 0; i < 16; i++) begin
      wv_stim stim = stim_with(-1, null);
      if (i >= 8) begin
        stim.tick_given = 1;
        stim.tick = first + 16'(i + 1);
      end
      stims.push_back(stim);
    end
    play(stims);
    settle();
    expect_model(env.align.adoptions == 1 && slips() == 0, "one adoption without slips");
    end_run();

    // lanes 1 to 7 jump and lane 0 does not: adopted, only lane 0 slips, then it jumps too
    foreach (skews[k]) skews[k] = env.rng.range(0, 8);
    skews[0] = 0;
    begin_run(skews);
    first = 16'(env.rng.below(65536));
    env.start_traffic(first);
    stims.delete();
    for (int i = 0; i < 22; i++) begin
      wv_stim stim = stim_with(-1, null);
      if (i >= 8) begin
        stim.tick_given = 1;
        stim.tick = first + 16'(i + 1);
      end
      if (i >= 8 && i < 16) stim.fault[0] = offset_fault(-1);
      stims.push_back(stim);
    end
    play(stims);
    settle();
    expect_model(env.align.adoptions >= 1 && env.align.slips[0] == 1 && env.align.refusals[0] >= 1,
                 "adoption with lane 0 slipping, then refused");
    expect_model(env.align.in_sync(0), "lane 0 back in step");
    end_run();
  endtask
endclass

// a lane falls 1 to 8 cycles behind the read point and stretches it at the next decision
class wv_test_align_late_rejoin extends wv_align_test;
  function new();
    super.new("align_late_rejoin");
  endfunction

  virtual task body();
    for (int late = 1; late <= 8; late++) begin
      int skews[LANES];
      int lane = env.rng.below(LANES);
      int partner = (lane + 1 + env.rng.below(LANES - 1)) % LANES;
      wv_stim stims[$];

      // a second lane at the largest skew keeps the read point, so the late lane causes no skip
      foreach (skews[k]) skews[k] = env.rng.range(0, 8 - late);
      skews[lane] = 8 - late;
      skews[partner] = 8 - late;
      begin_run(skews);
      env.start_traffic(16'(env.rng.below(65536)));
      for (int i = 0; i < 28; i++)
      stims.push_back(stim_with(i == 5 ? lane : -1, delay_fault(late)));
      play(stims);
      settle();
      expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == late, $sformatf(
                   "one stretch by %0d", late));
      expect_model(lane_at(lane, 1), $sformatf("lane %0d is the read point", lane));
      end_run();
    end
  endtask
endclass

// a late lane that would push the earliest lane past the FIFO is refused at every decision
class wv_test_align_beyond_window extends wv_align_test;
  function new();
    super.new("align_beyond_window");
  endfunction

  virtual task body();
    int skews[LANES] = '{0, 3, 3, 3, 3, 3, 3, 3};
    wv_stim stims[$];
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 30; i++) stims.push_back(stim_with(i == 4 ? 5 : -1, delay_fault(6)));
    play(stims);
    settle();
    expect_model(env.align.refusals[5] >= 20 && env.align.stretches == 0, "refused rejoins");
    end_run();
  endtask
endclass

// gaps inside frames, a lane dead from reset, and a lane whose valid drops in mid-frame
class wv_test_align_gaps extends wv_align_test;
  function new();
    super.new("align_gaps");
  endfunction

  virtual task body();
    int skews[LANES] = '{0, 3, 3, 3, 3, 3, 3, 3};
    wv_stim stims[$];
    wv_stim dropped;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 44; i++) begin
      wv_stim stim = stim_with(-1, null);
      wv_lane_fault fault;
      if (i < 8) stim.fault[6] = dead_fault();
      if (i == 11) begin
        fault = new();
        fault.gap_word = 6;
        fault.gap_cycles = 1;
        stim.fault[0] = fault;
      end
      if (i == 16) begin
        fault = new();
        fault.gap_word = 9;
        fault.gap_cycles = 1;
        stim.fault[5] = fault;
      end
      if (i == 22) dropped = stim;
      stims.push_back(stim);
    end
    foreach (stims[i]) env.queue(stims[i]);

    // lane 3 loses words 9 to 15 of one frame
    env.wait_sent(dropped);
    for (int i = env.lanes[3].words.size() - 1; i >= 0; i--) begin
      longint cycle = env.lanes[3].words[i].cycle;
      if (cycle >= dropped.slot.word0[3] + 9 && cycle <= dropped.slot.word15[3])
        env.lanes[3].words.delete(i);
    end
    env.wait_sent(stims[$]);
    settle();
    expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == 1,
                 "one stretch by 1 after the gap on the read-point lane");
    expect_model(env.align.slips[5] == 1 && env.align.slips[3] == 1 && slips() == 2,
                 "slips from the read-point gap and the dropped words");
    for (int k = 0; k < LANES; k++)
      expect_model(env.align.in_sync(k), $sformatf("lane %0d in step at the end", k));
    end_run();
  endtask
endclass

// three lanes late in one tick: all accepted, then one refused because an on-time lane would overflow
class wv_test_align_several_late extends wv_align_test;
  function new();
    super.new("align_several_late");
  endfunction

  task late_lanes(int skews[LANES], int late[LANES]);
    wv_stim stims[$];
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 28; i++) begin
      wv_stim stim = stim_with(-1, null);
      if (i == 5) foreach (late[k]) if (late[k] > 0) stim.fault[k] = delay_fault(late[k]);
      stims.push_back(stim);
    end
    play(stims);
    settle();
  endtask

  virtual task body();
    int skews[LANES] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int late [LANES] = '{0, 2, 0, 0, 5, 0, 7, 0};
    late_lanes(skews, late);
    expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == 7, "one stretch by 7");
    expect_model(lane_at(6, 1), "lane 6 is the read point");
    expect_model(lane_at(4, 3), "lane 4 at read delay 3");
    expect_model(lane_at(1, 6), "lane 1 at read delay 6");
    end_run();

    skews = '{0, 3, 3, 3, 3, 3, 3, 3};
    late  = '{0, 0, 2, 0, 0, 5, 0, 7};
    late_lanes(skews, late);
    expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == 5, "one stretch by 5");
    expect_model(env.align.refusals[7] >= 3 && !env.align.in_sync(7), "lane 7 refused");
    expect_model(lane_at(5, 1), "lane 5 is the read point");
    end_run();
  endtask
endclass

// the offsets at the ends of the range: 8 cycles early joins at read delay 9, 8 late stretches by 8
class wv_test_align_exact8 extends wv_align_test;
  function new();
    super.new("align_exact8");
  endfunction

  virtual task body();
    int skews[LANES];
    wv_stim stims[$];

    // lane 0 eight cycles early slips once and joins again with read delay 9
    skews = '{0, 8, 8, 8, 8, 8, 8, 8};
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 14; i++) stims.push_back(stim_with(i == 5 ? 0 : -1, offset_fault(3)));
    play(stims);
    settle();
    expect_model(slips() == 1 && env.align.stretches == 0 && env.align.skips == 0,
                 "one slip, no move");
    expect_model(lane_at(0, 9), "lane 0 at read delay 9");
    end_run();

    // lane 3 falls eight cycles behind the others
    foreach (skews[k]) skews[k] = 0;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    stims.delete();
    for (int i = 0; i < 28; i++) stims.push_back(stim_with(i == 5 ? 3 : -1, delay_fault(8)));
    play(stims);
    settle();
    expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == 8, "one stretch by 8");
    expect_model(lane_at(3, 1) && lane_at(0, 9),
                 "lane 3 is the read point, lane 0 at read delay 9");
    end_run();
  endtask
endclass

// LANE_EN written while the aligner collects: lane 4 after its frame, lane 7 after taking part
class wv_test_align_collect_enable extends wv_align_test;
  function new();
    super.new("align_collect_enable");
  endfunction

  virtual task body();
    int skews[LANES] = '{0, 0, 0, 0, 0, 0, 0, 5};
    wv_stim stims[$];
    longint first;
    begin_run(skews);
    env.write_reg("CTRL", 32'h0000_00EF);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 44; i++) stims.push_back(stim_with(-1, null));
    foreach (stims[i]) env.queue(stims[i]);
    while (env.align.first_good < 0) env.wait_cycles(1);
    first = env.align.first_good;
    env.wait_until(first + 5);
    env.write_reg("CTRL", 32'h0000_00FF);
    env.wait_until(first + 10);
    env.write_reg("CTRL", 32'h0000_007F);
    env.wait_until(first + 16 * 8);
    expect_model(env.align.starts == 1 && env.align.read_point == 7, "lane 7 is the read point");
    expect_model(env.align.skips == 1 && env.align.skip_sizes[0] == 5,
                 "the read point moved 5 cycles earlier after three decisions");
    expect_model(lane_at(4, 1), "lane 4 joined");
    expect_model(!env.align.in_sync(7), "lane 7 out while disabled");
    env.write_reg("CTRL", 32'h0000_00FF);
    env.wait_sent(stims[$]);
    settle();
    expect_model(env.align.stretches == 1 && env.align.stretch_sizes[0] == 5,
                 "lane 7 moved the read point back");
    expect_model(lane_at(7, 1), "lane 7 joined");
    end_run();
  endtask
endclass

// a lane that slips stays out for the next tick although its next word 0 is in time
class wv_test_align_slip_boundary extends wv_align_test;
  function new();
    super.new("align_slip_boundary");
  endfunction

  virtual task body();
    int skews[LANES];
    wv_stim stims[$];
    foreach (skews[k]) skews[k] = env.rng.range(0, 8);
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 48; i++) begin
      wv_lane_fault fault = new();
      fault.index_word  = 15;
      fault.index_value = 3;
      stims.push_back(stim_with(i >= 5 && i <= 21 && i % 4 == 1 ? env.rng.below(LANES) : -1, fault
                      ));
    end
    play(stims);
    settle();
    expect_model(slips() == 5, "five slips");
    for (int k = 0; k < LANES; k++)
      expect_model(env.align.in_sync(k), $sformatf("lane %0d in step at the end", k));
    end_run();
  endtask
endclass

initial begin
  static wv_test_align_cases align_cases = new();
  static wv_test_align_late_rejoin align_late_rejoin = new();
  static wv_test_align_beyond_window align_beyond_window = new();
  static wv_test_align_gaps align_gaps = new();
  static wv_test_align_several_late align_several_late = new();
  static wv_test_align_exact8 align_exact8 = new();
  static wv_test_align_collect_enable align_collect_enable = new();
  static wv_test_align_slip_boundary align_slip_boundary = new();
  tests.push_back(align_cases);
  tests.push_back(align_late_rejoin);
  tests.push_back(align_beyond_window);
  tests.push_back(align_gaps);
  tests.push_back(align_several_late);
  tests.push_back(align_exact8);
  tests.push_back(align_collect_enable);
  tests.push_back(align_slip_boundary);
end
