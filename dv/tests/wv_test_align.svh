// The environment plans each tick before it is sent and has no rejoin or stretch rule, so the
// receiver model of the unit bench follows the pins and corrects each tick's alignment fields at
// t_T + 3, long before its frame is due.
class wv_align_shadow;
  wv_env env;
  wv_rx_tb_pkg::wv_rx_model model;
  longint start;
  longint last_row0;
  int records;
  int last_index;
  bit [7:0] skew_pending;
  int crc_optional[LANES];

  function new(wv_env env);
    this.env = env;
    model = new();
    restart(0);
  endfunction

  function void restart(longint first_cycle);
    model.reset(first_cycle);
    model.clear_counts();
    start = first_cycle;
    last_row0 = -1;
    records = 0;
    last_index = -1;
    skew_pending = '0;
    foreach (crc_optional[k]) crc_optional[k] = 0;
  endfunction

  // the pins of cycle n are stable at the rising edge that ends it
  task run();
    forever begin
      @(posedge env.vif.clk);
      step(env.vif.cycle);
    end
  endtask

  // the next slot sent with the most of the word 0s read, since a lane a whole tick late matches the one before
  function wv_slot find_slot();
    wv_slot best;
    int best_count = 0;
    foreach (env.model.slots[i]) begin
      int count = 0;
      if (env.model.slots[i].index <= last_index) continue;
      for (int k = 0; k < LANES; k++) begin
        if (model.insync_start[k] && model.read_present[k][0]
            && env.model.slots[i].word0[k] == model.read_arrival[k][0])
          count++;
      end
      if (count > best_count) begin
        best = env.model.slots[i];
        best_count = count;
      end
    end
    if (best != null) return best;
    foreach (env.model.slots[i])
    if (env.model.slots[i].index == last_index + 1) return env.model.slots[i];
    return null;
  endfunction

  function void step(longint cycle);
    wv_rx_tb_pkg::pin_t pins[LANES];
    bit [7:0] crc_event = '0;
    bit [7:0] framing_event = '0;
    bit [7:0] slip_event = '0;
    if (cycle < start) return;
    for (int k = 0; k < LANES; k++) begin
      pins[k].valid = env.vif.rx_valid[k];
      pins[k].data = env.vif.rx_data[k];
      pins[k].sideband = env.vif.rx_sideband[k];
    end
    // LANE_EN reaches the aligner one cycle after the access cycle of its write
    model.step(cycle, pins, env.model.lane_enable_at(cycle - 1), 1'b0);

    while (model.events.size() > 0) begin
      wv_rx_tb_pkg::expected_event_t item = model.events.pop_front();
      int lane = item.key / 4;
      if (item.key >= wv_rx_tb_pkg::EVENT_ADOPT) continue;
      case (item.key % 4)
        wv_rx_tb_pkg::EVENT_CRC: begin
          if (item.optional) crc_optional[lane]++;
          else crc_event[lane] = 1;
        end
        wv_rx_tb_pkg::EVENT_FRAMING: framing_event[lane] = 1;
        wv_rx_tb_pkg::EVENT_SLIP: slip_event[lane] = 1;
        default: skew_pending[lane] = 1;
      endcase
    end

    if (model.exp_rec_valid) begin
      wv_slot slot = find_slot();
      longint t_cycle = cycle - 2;
      records++;
      // after the traffic stops the aligner goes on reading empty ticks that no one sent
      if (slot == null) begin
        if (env.traffic_on)
          check(0, $sformatf(
                "receiver model read tick %0d (t_T %0d) that the environment never sent",
                model.exp_rec.tick,
                t_cycle
                ));
        return;
      end
      last_index = slot.index;
      slot.t_cycle = t_cycle;
      slot.stretch = last_row0 >= 0 ? int'(model.r_cur - last_row0) - WORDS : 0;
      slot.tick = model.exp_rec.tick;
      slot.lane_fail = model.exp_rec.lane_fail;
      slot.out_of_sync = model.exp_rec.out_of_sync;
      slot.adopted = model.exp_rec.adopted;
      slot.stretched = model.exp_rec.stretched;
      slot.crc_event = crc_event;
      slot.framing_event = framing_event;
      slot.slip_event = slip_event;
      slot.skew_event = skew_pending;
      skew_pending = '0;
      last_row0 = model.r_cur;
    end
  endfunction
endclass

virtual class wv_align_test extends wv_test;
  wv_align_shadow shadow;
  wv_coef_set set;

  function new(string name);
    super.new(name);
  endfunction

  task begin_run(int skews[LANES]);
    string text = "";
    foreach (skews[k]) text = {text, $sformatf(" %0d", skews[k])};
    note($sformatf("%s: lane skews%s", name, text));
    env.reset_dut(3);
    foreach (skews[k]) env.skew[k] = skews[k];
    if (shadow == null) begin
      shadow = new(env);
      fork
        shadow.run();
      join_none
    end
    shadow.restart(env.reset_release + 2);
    if (set == null) begin
      set = new();
      set.fill_physical(env.rng);
    end
    env.configure(set);
    env.fill = env.FILL_SPARSE;
  endtask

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

  // queue the ticks and wait until the last one is on its way
  task play(wv_stim stims[$]);
    foreach (stims[i]) env.queue(stims[i]);
    env.wait_sent(stims[$]);
  endtask

  // CRC_ERR of a lane whose frame also lost words may or may not count, so it is checked as a range
  task check_counters();
    env.check_counter("FRAMES_SENT", -1);
    env.check_counter("ADOPTIONS", -1);
    env.check_counter("STRETCHES", -1);
    for (int k = 0; k < LANES; k++) begin
      bit ambiguous = 1;
      int unsigned expected;
      bit [31:0] value;
      int tries = 0;
      env.check_counter("FRAMING_ERR", k);
      env.check_counter("SLIP", k);
      env.check_counter("SKEW_ERR", k);
      while (1) begin
        expected = env.model.counter_value("CRC_ERR", k, env.now(), ambiguous);
        if (!ambiguous || tries > 64) break;
        tries++;
        env.wait_cycles(1);
      end
      check(!ambiguous, $sformatf("CRC_ERR[%0d]: no quiet cycle to read it", k));
      env.read_reg("CRC_ERR", value, k);
      check(value >= expected && value <= expected + shadow.crc_optional[k], $sformatf(
            "CRC_ERR[%0d]: %0d, expected %0d to %0d",
            k,
            value,
            expected,
            expected + shadow.crc_optional[k]
            ));
    end
  endtask

  // a few plain ticks after the test's own, so the model state can be looked at
  task settle();
    env.wait_cycles(4 * WORDS);
  endtask

  // the frames of ticks whose read point moved are due later than the environment first planned
  task end_run();
    longint limit;
    check_counters();
    check(shadow.records > 2, "the receiver model read no ticks");
    env.stop_traffic();
    while (env.traffic_on) env.wait_cycles(1);
    limit = env.now() + 4 * WORDS + LATENCY + WORDS;
    while (env.model.slots.size() > 0 && env.now() < limit) env.wait_cycles(1);
    env.drain();
  endtask

  function void expect_model(bit ok, string what);
    check(ok, $sformatf("scenario did not happen: %s", what));
  endfunction
endclass

// the three alignment cases of the design review
class wv_test_align_cases extends wv_align_test;
  function new();
    super.new("align_cases");
  endfunction

  virtual task body();
    int skews[LANES];
    wv_stim stims[$];
    bit [15:0] first;

    // lane 7 a tick ahead at start-up: the other seven start, lane 7 slips until it falls in step
    foreach (skews[k]) skews[k] = env.rng.range(0, 4);
    begin_run(skews);
    first = 16'(env.rng.below(65536));
    env.start_traffic(first);
    stims.delete();
    for (int i = 0; i < 14; i++) stims.push_back(stim_with(7, offset_fault(1)));
    for (int i = 0; i < 8; i++) stims.push_back(stim_with(-1, null));
    play(stims);
    settle();
    expect_model(shadow.model.n_starts == 1 && shadow.model.n_slip >= 3,
                 "lane 7 left out and slipping");
    expect_model(shadow.model.in_sync[7], "lane 7 back in step");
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
    expect_model(shadow.model.n_adopt == 1 && shadow.model.n_slip == 0,
                 "one adoption without slips");
    end_run();

    // lanes 1 to 7 jump and lane 0 does not: adopted, only lane 0 slips, then it jumps too
    foreach (skews[k]) skews[k] = env.rng.range(0, 8);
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
    expect_model(shadow.model.n_adopt >= 1 && shadow.model.n_slip >= 1,
                 "adoption with lane 0 slipping");
    expect_model(shadow.model.in_sync[0], "lane 0 back in step");
    end_run();
  endtask
endclass

// a lane late by 1 to 8 cycles stretches the read point, and latency counts from it afterwards
class wv_test_align_late_rejoin extends wv_align_test;
  function new();
    super.new("align_late_rejoin");
  endfunction

  virtual task body();
    for (int late = 1; late <= 8; late++) begin
      int skews[LANES];
      int lane = 0;
      wv_stim stims[$];
      foreach (skews[k]) begin
        skews[k] = env.rng.range(0, 8 - late);
        if (skews[k] > skews[lane]) lane = k;
      end
      begin_run(skews);
      env.start_traffic(16'(env.rng.below(65536)));
      for (int i = 0; i < 16; i++)
      stims.push_back(stim_with(i >= 5 ? lane : -1, delay_fault(late)));
      play(stims);
      settle();
      expect_model(shadow.model.n_stretch == 1 && shadow.model.stretch_sizes[0] == late, $sformatf(
                   "one stretch by %0d", late));
      expect_model(shadow.model.in_sync[lane] && shadow.model.delay[lane] == 1, $sformatf(
                   "lane %0d is the read point", lane));
      end_run();
    end
  endtask
endclass

// a late lane that would push the earliest lane past the FIFO is refused every tick
class wv_test_align_beyond_window extends wv_align_test;
  function new();
    super.new("align_beyond_window");
  endfunction

  virtual task body();
    int skews[LANES] = '{0, 3, 3, 3, 3, 3, 3, 3};
    wv_stim stims[$];
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 14; i++) stims.push_back(stim_with(i >= 4 ? 5 : -1, delay_fault(6)));
    play(stims);
    settle();
    expect_model(shadow.model.n_skew >= 5 && shadow.model.n_stretch == 0, "refused rejoins");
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
    for (int i = 0; i < 30; i++) begin
      wv_stim stim = stim_with(-1, null);
      wv_lane_fault fault;
      if (i < 8) begin
        fault = new();
        fault.dead = 1;
        stim.fault[6] = fault;
      end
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
    expect_model(shadow.model.n_stretch == 1, "one stretch after the gap on the read-point lane");
    expect_model(shadow.model.n_slip == 2, "slips from the read-point gap and the dropped words");
    for (int k = 0; k < LANES; k++)
      expect_model(shadow.model.in_sync[k], $sformatf("lane %0d in step at the end", k));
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
    for (int i = 0; i < 16; i++) begin
      wv_stim stim = stim_with(-1, null);
      if (i >= 5) foreach (late[k]) if (late[k] > 0) stim.fault[k] = delay_fault(late[k]);
      stims.push_back(stim);
    end
    play(stims);
    settle();
  endtask

  virtual task body();
    int skews[LANES] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int late [LANES] = '{0, 2, 0, 0, 5, 0, 7, 0};
    late_lanes(skews, late);
    expect_model(shadow.model.n_stretch == 1 && shadow.model.stretch_sizes[0] == 7,
                 "one stretch by 7");
    expect_model(shadow.model.in_sync[6] && shadow.model.delay[6] == 1, "lane 6 is the read point");
    expect_model(shadow.model.in_sync[4] && shadow.model.delay[4] == 3, "lane 4 at read delay 3");
    expect_model(shadow.model.in_sync[1] && shadow.model.delay[1] == 6, "lane 1 at read delay 6");
    end_run();

    skews = '{0, 3, 3, 3, 3, 3, 3, 3};
    late  = '{0, 0, 2, 0, 0, 5, 0, 7};
    late_lanes(skews, late);
    expect_model(shadow.model.n_stretch == 1 && shadow.model.stretch_sizes[0] == 5,
                 "one stretch by 5");
    expect_model(shadow.model.n_skew >= 3 && !shadow.model.in_sync[7], "lane 7 refused");
    expect_model(shadow.model.in_sync[5] && shadow.model.delay[5] == 1, "lane 5 is the read point");
    end_run();
  endtask
endclass

// a word 0 readable exactly 8 cycles after row 0 is late only when words 0 to 3 are in time and match
class wv_test_align_exact8 extends wv_align_test;
  function new();
    super.new("align_exact8");
  endfunction

  virtual task body();
    int skews[LANES];
    wv_stim stims[$];
    wv_lane_fault fault;

    // lane 0 eight cycles early slips once and joins again with read delay 9
    skews = '{0, 8, 8, 8, 8, 8, 8, 8};
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 14; i++) stims.push_back(stim_with(i == 5 ? 0 : -1, offset_fault(3)));
    play(stims);
    settle();
    expect_model(shadow.model.n_slip == 1 && shadow.model.n_stretch == 0, "one slip, no stretch");
    expect_model(shadow.model.in_sync[0] && shadow.model.delay[0] == 9, "lane 0 at read delay 9");
    end_run();

    // lane 3 eight cycles late with words 0 to 3 spread to r + 13, then a whole tick late
    foreach (skews[k]) skews[k] = 0;
    begin_run(skews);

    // every tick carries the same towers, so lane 3 a tick behind gives the expected towers
    env.template = new();
    env.template.fill_sparse(env.rng, 1200, 12, 30000);
    env.fill = env.FILL_TEMPLATE;
    env.start_traffic(16'(env.rng.below(65536)));
    stims.delete();
    for (int i = 0; i < 16; i++) begin
      wv_stim stim = stim_with(-1, null);
      if (i == 5 || i == 6) stim.fault[3] = delay_fault(8);
      if (i == 6) begin
        stim.fault[3].gap_word   = 1;
        stim.fault[3].gap_cycles = 4;
      end
      if (i >= 7) begin
        fault = delay_fault(16);
        fault.tick_offset = 1;
        stim.fault[3] = fault;
      end
      stims.push_back(stim);
    end

    // checked while lane 3 is still a tick late, because the plain ticks after the queue put it out again
    foreach (stims[i]) env.queue(stims[i]);
    env.wait_sent(stims[12]);
    settle();
    expect_model(shadow.model.n_stretch == 0, "no stretch");
    expect_model(shadow.model.rejoin_delays.size() > 0 && 9 inside {shadow.model.rejoin_delays},
                 "a join with read delay 9");
    expect_model(shadow.model.in_sync[3] && shadow.model.delay[3] == 1, "lane 3 back in step");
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
    for (int i = 0; i < 20; i++) stims.push_back(stim_with(-1, null));
    foreach (stims[i]) env.queue(stims[i]);
    while (env.first_good < 0) env.wait_cycles(1);
    first = env.first_good;
    env.wait_until(first + 3);
    env.write_reg("CTRL", 32'h0000_00FF);
    env.wait_until(first + 10);
    env.write_reg("CTRL", 32'h0000_007F);
    env.wait_until(first + 16 * 5);
    expect_model(shadow.model.n_starts == 1 && shadow.model.read_point == 7,
                 "lane 7 is the read point");
    expect_model(shadow.model.in_sync[4] && shadow.model.delay[4] == 6,
                 "lane 4 joined a tick late");
    expect_model(!shadow.model.in_sync[7], "lane 7 out while disabled");
    env.write_reg("CTRL", 32'h0000_00FF);
    env.wait_sent(stims[$]);
    settle();
    expect_model(shadow.model.in_sync[7] && shadow.model.delay[7] == 1, "lane 7 joined");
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
    for (int i = 0; i < 26; i++) begin
      wv_lane_fault fault = new();
      fault.index_word  = 15;
      fault.index_value = 3;
      stims.push_back(stim_with(i >= 5 && i <= 21 && i % 4 == 1 ? env.rng.below(LANES) : -1, fault
                      ));
    end
    play(stims);
    settle();
    expect_model(shadow.model.n_slip == 5, "five slips");
    for (int k = 0; k < LANES; k++)
      expect_model(shadow.model.in_sync[k], $sformatf("lane %0d in step at the end", k));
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
