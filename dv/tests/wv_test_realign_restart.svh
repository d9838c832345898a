// CTRL.REALIGN in run at rows across a tick, in idle and in collect, and in the tick of a late
// lane's acceptance and of an adoption
class wv_test_realign_restart extends wv_align_test;

  localparam int STATE_IDLE = 0;
  localparam int STATE_COLLECT = 1;
  localparam int STATE_RUN = 2;
  localparam int ROW15 = 2;
  localparam int IDLE_FROM = 3;
  localparam int DELAYED = 5;

  // from the start-up rules: f is 1 to 17 cycles after t_T, and run starts 26 to 41 cycles after f
  localparam int RESTART_FIRST = 27;
  localparam int RESTART_LAST = 58;

  function new();
    super.new("realign_restart");
  endfunction

  task wait_read(wv_stim stim);
    int waited = 0;
    env.wait_sent(stim);
    while (stim.slot.index < 0 && !stim.slot.dropped && waited < 8 * WORDS) begin
      env.wait_cycles(1);
      waited++;
    end
    check(stim.slot.index >= 0, $sformatf("tick %04h was never read", stim.slot.tick));
  endtask

  task realign_at(longint cycle);
    wv_apb_result_t result;
    bit [7:0] enables = env.model.lane_enable_at(cycle);
    env.wait_until(cycle - 1);
    env.apb.write(env.address("CTRL"), {23'h0, 1'b1, enables}, result);
    check(result.done == cycle, $sformatf(
          "realign completed in cycle %0d, expected %0d", result.done, cycle));
  endtask

  task read_status(longint setup, output bit [1:0] state, output bit [7:0] in_sync);
    bit [31:0] value;
    env.wait_until(setup);
    env.read_reg("STATUS", value);
    state   = value[1:0];
    in_sync = value[15:8];
  endtask

  task expect_status(longint setup, int state, bit [7:0] in_sync, string when);
    bit [1:0] state_read;
    bit [7:0] in_sync_read;
    read_status(setup, state_read, in_sync_read);
    check(state_read == 2'(state) && in_sync_read == in_sync, $sformatf(
          "%s: STATUS state %0d, in sync %08b, expected state %0d, in sync %08b",
          when,
          state_read,
          in_sync_read,
          state,
          in_sync
          ));
  endtask

  task expect_global(string name, int unsigned expected, string when);
    bit [31:0] value;
    env.read_reg(name, value);
    check(value == expected, $sformatf("%s: %s %0d, expected %0d", when, name, value, expected));
  endtask

  // after a realign that ends the run with the tick of t_end: no frame until start-up has run
  // again, then frames at the fixed latency
  task expect_restart(int starts, longint t_end, string when, int first_low = RESTART_FIRST,
                      int first_high = RESTART_LAST);
    int frames_before;
    wv_slot first;
    longint limit = t_end + first_high + 4 * WORDS;
    env.wait_until(t_end + LATENCY + WORDS + 1);
    frames_before = env.gt.frames;
    while (!(env.align.starts > starts && env.align.state == env.align.RUN) && env.now() < limit)
      env.wait_cycles(1);
    expect_model(env.align.starts == starts + 1, $sformatf("%s: start-up once more", when));
    if (env.align.starts != starts + 1) return;
    first = env.align.current;
    check(
        first.t_cycle + ROW0_READ - t_end >= first_low &&
              first.t_cycle + ROW0_READ - t_end <= first_high,
        $sformatf(
        "%s: first row 0 after the realign in cycle %0d, %0d cycles after t of the last tick",
        when,
        first.t_cycle + ROW0_READ,
        first.t_cycle + ROW0_READ - t_end
        ));
    env.wait_until(first.t_cycle + LATENCY - 1);
    check(env.gt.frames == frames_before, $sformatf(
          "%s: %0d frames between the last tick and the first tick after start-up",
          when,
          env.gt.frames - frames_before
          ));
    env.wait_received(first);
    check(first.received && first.arrival == first.t_cycle + LATENCY, $sformatf(
          "%s: first frame after start-up %s",
          when,
          first.received ? $sformatf(
              "at latency %0d", first.arrival - first.t_cycle
          ) : "missing"
          ));
  endtask

  // a realign whose access cycle is the given row of the tick after the one queued first
  task realign_in_tick(int row, bit idle_again, bit wait_restart, output longint t_end);
    wv_stim previous = new();
    wv_stim target = new();
    wv_stim after[2];
    longint row0;
    int starts = env.align.starts;
    string when = $sformatf("realign at row %0d", row);
    foreach (after[i]) after[i] = new();
    env.queue(previous);
    env.queue(target);
    foreach (after[i]) env.queue(after[i]);
    wait_read(previous);
    row0  = previous.slot.t_cycle + ROW0_READ + WORDS;
    t_end = row0 - ROW0_READ;
    realign_at(row0 + row);
    if (row0 + row <= t_end) expect_status(t_end + 1, STATE_RUN, ~previous.slot.out_of_sync, when);
    expect_status(t_end + IDLE_FROM, STATE_IDLE, 8'h00, when);

    // realign while idle: idle from the next cycle
    if (idle_again) begin
      realign_at(t_end + IDLE_FROM + 3);
      expect_status(t_end + IDLE_FROM + 4, STATE_IDLE, 8'h00, {when, ", then in idle"});
    end
    if (!wait_restart) return;
    expect_model(target.slot.t_cycle == t_end && target.slot.finished, $sformatf(
                 "%s: tick %04h read with t %0d", when, target.slot.tick, t_end));
    env.wait_received(target.slot);
    check(target.slot.received, $sformatf("%s: no frame for the tick in flight", when));
    foreach (after[i])
      check(!after[i].slot.received, $sformatf(
            "%s: frame for tick %04h after the realign", when, after[i].slot.tick));
    expect_restart(starts, t_end, when);
  endtask

  virtual task body();
    int skews[LANES];
    int rows[$] = '{0, 1, 6, 12, 13, 14, 15};
    longint t_end;
    longint collect_start;
    longint w;
    int starts;
    wv_stim stims[$];
    int lane;
    int jump = 8;
    bit [15:0] tick;

    // in run at rows across the tick
    foreach (skews[k]) skews[k] = env.rng.range(0, 8);
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    env.wait_cycles(WORDS * 8);
    rows.shuffle();
    foreach (rows[i]) realign_in_tick(rows[i], i == 0, 1, t_end);

    // in collect after a realign in run: idle from the next cycle, and start-up again; it takes
    // frames whose word 15 arrives from the cycle before the write on, so its bounds are w - 1 to
    // w + 16 for f
    for (int delay = 4; delay <= 20; delay += 8) begin
      realign_in_tick(env.rng.range(0, 15), 0, 0, t_end);
      starts = env.align.starts;
      while (env.align.state != env.align.COLLECT && env.now() < t_end + 4 * WORDS)
      env.wait_cycles(1);
      expect_model(env.align.state == env.align.COLLECT, "aligner model collects");
      collect_start = env.now() - 1;
      w = collect_start + delay;
      expect_status(w - 3, STATE_COLLECT, 8'h00, $sformatf("collect, %0d cycles in", delay - 3));
      realign_at(w);
      expect_status(w + 1, STATE_IDLE, 8'h00, $sformatf("realign %0d cycles into collect", delay));
      expect_model(env.align.starts == starts, "no start between the realigns");
      expect_restart(starts, w, $sformatf("realign %0d cycles into collect", delay),
                     RESTART_FIRST - 2, RESTART_LAST - 1);
    end
    expect_global("ADOPTIONS", 0, "after realigns without adoptions");
    expect_global("STRETCHES", 0, "after realigns without moves");
    end_run();

    // a late lane would be accepted at the decision of the tick ended by the realign
    foreach (skews[k]) skews[k] = env.rng.range(0, 7);
    lane = env.rng.below(LANES);
    foreach (skews[k]) if (skews[k] > skews[lane]) skews[k] = skews[lane];
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    stims.delete();
    for (int i = 0; i <= DELAYED; i++)
      stims.push_back(stim_with(i == DELAYED ? lane : -1, delay_fault(1)));
    foreach (stims[i]) env.queue(stims[i]);
    wait_read(stims[DELAYED]);
    starts = env.align.starts;
    t_end  = stims[DELAYED].slot.t_cycle + WORDS;
    realign_at(t_end + ROW0_READ + env.rng.range(0, 15));
    expect_restart(starts, t_end, "realign in the tick of an acceptance");
    expect_model(env.align.stretches == 0 && env.align.skips == 0 && env.align.slips[lane] == 1,
                 $sformatf("lane %0d slipped and was not accepted", lane));
    expect_model(env.align.read_point == lane, $sformatf(
                 "lane %0d is the read point after start-up", lane));
    settle();
    expect_global("STRETCHES", 0, "after a realign in the tick of an acceptance");
    end_run();

    // an adopted tick number in the tick ended by the realign
    foreach (skews[k]) skews[k] = env.rng.range(0, 8);
    begin_run(skews);
    tick = 16'(env.rng.below(65536));
    env.start_traffic(tick);
    stims.delete();
    for (int i = 0; i <= jump; i++) begin
      wv_stim stim = stim_with(-1, null);
      if (i == jump) tick += 16'd1;
      stim.tick_given = 1;
      stim.tick = tick;
      tick += 16'd1;
      stims.push_back(stim);
    end
    foreach (stims[i]) env.queue(stims[i]);
    wait_read(stims[jump-1]);
    starts = env.align.starts;
    t_end  = stims[jump-1].slot.t_cycle + WORDS;
    realign_at(t_end + ROW0_READ + env.rng.range(0, 15));
    expect_restart(starts, t_end, "realign in the tick of an adoption");
    expect_model(stims[jump].slot.adopted && stims[jump].slot.received, $sformatf(
                 "tick %04h adopted and sent", stims[jump].slot.tick));
    settle();
    expect_global("ADOPTIONS", 1, "after a realign in the tick of an adoption");
    expect_global("STRETCHES", 0, "after a realign in the tick of an adoption");
    end_run();
  endtask
endclass

initial begin
  static wv_test_realign_restart test = new();
  tests.push_back(test);
end
