// COUNT_CLEAR next to the count of an adoption and of a stretch
class wv_test_clear_events extends wv_align_test;

  // the events of tick T are counted at the end of cycle t_T + 3
  localparam int EVENT_OFFSET = 3;
  localparam int READ_OFFSET = 14;
  localparam int SPACING = 12;

  int deltas[$] = '{0, -1, 1};

  function new();
    super.new("clear_events");
  endfunction

  // the slot of a queued tick once the model has read its row 0, so its t_T is the one read
  task wait_read(wv_stim stim);
    int waited = 0;
    env.wait_sent(stim);
    while (stim.slot.index < 0 && !stim.slot.dropped && waited < 8 * WORDS) begin
      env.wait_cycles(1);
      waited++;
    end
    check(stim.slot.index >= 0, $sformatf("tick %04h was never read", stim.slot.tick));
  endtask

  task clear_at(longint cycle);
    wv_apb_result_t result;
    bit [7:0] enables = env.model.lane_enable_at(cycle);
    env.wait_until(cycle - 1);
    env.apb.write(env.address("CTRL"), {21'h0, 1'b1, 2'b00, enables}, result);
    check(result.done == cycle, $sformatf(
          "clear completed in cycle %0d, expected %0d", result.done, cycle));
  endtask

  // clear next to the counting cycle of the event of the given tick, then read the counter
  task clear_and_read(string name, wv_stim stim, int delta);
    longint event_cycle;
    bit [31:0] previous;
    bit [31:0] after;
    int unsigned expected = delta <= 0 ? 1 : 0;
    wait_read(stim);
    event_cycle = stim.slot.t_cycle + EVENT_OFFSET;
    env.wait_until(event_cycle - 8);
    env.read_reg(name, previous);
    clear_at(event_cycle + delta);
    env.wait_until(stim.slot.t_cycle + READ_OFFSET);
    env.read_reg(name, after);
    note($sformatf("%s reads %0d after a clear %0d cycles from its event", name, after, delta));
    check(after == expected, $sformatf(
          "%s reads %0d after a clear %0d cycles from its event in cycle %0d (%0d before the clear), expected %0d",
          name,
          after,
          delta,
          event_cycle,
          previous,
          expected
          ));
  endtask

  // every lane jumps its tick number by two, once per step
  task adoptions();
    int skews[LANES];
    wv_stim stims[$];
    int jumps[$];
    bit [15:0] tick;
    foreach (skews[k]) skews[k] = env.rng.range(0, 8);
    begin_run(skews);
    tick = 16'(env.rng.below(65536));
    env.start_traffic(tick);
    for (int i = 0; i < 8 + SPACING * deltas.size(); i++) begin
      wv_stim stim = stim_with(-1, null);
      if (i >= 8 && (i - 8) % SPACING == 0) begin
        tick += 16'd1;
        jumps.push_back(i);
      end
      stim.tick_given = 1;
      stim.tick = tick;
      tick += 16'd1;
      stims.push_back(stim);
    end
    foreach (stims[i]) env.queue(stims[i]);
    foreach (deltas[i]) clear_and_read("ADOPTIONS", stims[jumps[i]], deltas[i]);
    env.wait_sent(stims[$]);
    settle();
    foreach (jumps[i])
      expect_model(stims[jumps[i]].slot.adopted, $sformatf(
                   "tick %04h adopted", stims[jumps[i]].slot.tick));
    expect_model(env.align.adoptions == deltas.size() && slips() == 0, $sformatf(
                 "%0d adoptions without slips", deltas.size()));
    finish_run();
  endtask

  // lanes fall one cycle behind the read point in turn, and each stretches it at the decision of
  // the tick after its delay
  task stretches();
    int skews[LANES];
    int late_lanes[$];
    wv_stim stims[$];
    int stretch_ticks[$];
    int skew = env.rng.range(0, 8 - deltas.size());
    int total = 8;
    foreach (skews[k]) skews[k] = skew;
    for (int k = 0; k < LANES; k++) late_lanes.push_back(k);
    late_lanes.shuffle();
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    foreach (deltas[i]) begin
      stretch_ticks.push_back(total - 2);
      total += SPACING;
    end
    for (int i = 0; i < total; i++) stims.push_back(stim_with(-1, null));
    foreach (stretch_ticks[i]) begin
      stims[stretch_ticks[i]-1].fault[late_lanes[i]] = delay_fault(i + 1);
    end
    foreach (stims[i]) env.queue(stims[i]);
    foreach (deltas[i]) clear_and_read("STRETCHES", stims[stretch_ticks[i]], deltas[i]);
    env.wait_sent(stims[$]);
    settle();
    foreach (stretch_ticks[i])
      expect_model(stims[stretch_ticks[i]].slot.stretch_event, $sformatf(
                   "lane %0d accepted at the decision of tick %04h",
                   late_lanes[i],
                   stims[stretch_ticks[i]].slot.tick
                   ));
    expect_model(env.align.stretches == deltas.size() && env.align.skips == 0, $sformatf(
                 "%0d stretches by one cycle", deltas.size()));
    finish_run();
  endtask

  // the clears sit next to the global events, so only the lane counters and FRAMES_SENT are read
  // against the model
  task finish_run();
    env.check_counter("FRAMES_SENT", -1);
    for (int k = 0; k < LANES; k++) begin
      env.check_counter("CRC_ERR", k);
      env.check_counter("FRAMING_ERR", k);
      env.check_counter("SLIP", k);
      env.check_counter("SKEW_ERR", k);
    end
    check(env.model.frames_checked > 2, "no frames checked");
    env.drain();
  endtask

  virtual task body();
    adoptions();
    stretches();
  endtask
endclass

initial begin
  static wv_test_clear_events test = new();
  tests.push_back(test);
end
