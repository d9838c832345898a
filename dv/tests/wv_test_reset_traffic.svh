class wv_test_reset_traffic extends wv_test;

  localparam int FIRST_READ = 0;
  localparam int FIRST_WRITE = 1;
  localparam int HELD_READ = 2;
  localparam int RESTART_TICKS = 6;

  bit [15:0] next_tick;

  function new();
    super.new("reset_traffic");
    next_tick = 16'h2000;
  endfunction

  // reset for the given cycles; the lanes start again so that word 0 of a good frame is on the
  // pins in the first cycle after the block has left reset (for resets of three cycles or more),
  // and an APB transfer starts there too or waits through the reset
  task reset_and_restart(int cycles, int access);
    longint asserted = env.now() + 1;
    longint released = asserted + cycles;
    wv_stim stims[$];
    wv_apb_result_t result;
    wv_apb_result_t held;
    bit [31:0] value;
    bit [31:0] held_value;
    bit [31:0] threshold = 32'(env.rng.range(1, 2000));
    int first_read = -1;
    for (int i = 0; i < RESTART_TICKS; i++) begin
      wv_stim stim = new();
      stims.push_back(stim);
    end
    stims[0].delay = cycles > 3 ? cycles - 3 : 0;
    fork
      env.reset_dut(cycles);
      begin
        env.wait_until(asserted + 1);
        while (env.now() <= released + 1) begin
          check(env.vif.tx_valid === 1'b0, $sformatf(
                "tx_valid %b in cycle %0d, during reset", env.vif.tx_valid, env.now()));
          check(env.vif.pready === 1'b0, $sformatf(
                "pready %b in cycle %0d, during reset", env.vif.pready, env.now()));
          env.wait_cycles(1);
        end
      end
      begin
        env.wait_until(asserted + 1);
        env.start_traffic(next_tick);
        foreach (stims[i]) env.queue(stims[i]);
      end
      if (access == HELD_READ) begin
        env.wait_until(asserted + 1);
        env.apb.check_responses = 0;
        env.apb.read(env.address("ID"), held_value, held);
        env.apb.check_responses = 1;
      end
    join

    // the model forgets the traffic at the end of reset, but the lanes already run
    env.model.idle_since_reset = 0;
    if (access == HELD_READ) begin
      check(
          held.done >= released + 2 && held.done <= released + 4 && !held.slverr && held_value == ID_VALUE,
          $sformatf(
          "read held through reset (released in %0d): done in %0d, pslverr %0d, data %08h",
          released,
          held.done,
          held.slverr,
          held_value
          ));
    end else begin
      check(env.now() == released + 2, $sformatf(
            "reset released in cycle %0d, now %0d", released, env.now()));
    end
    if (access == FIRST_WRITE) begin
      env.apb.write(env.address("JET_THR"), threshold, result);
      check(result.setup == released + 2 && result.waits == 0 && !result.slverr, $sformatf(
            "write in the first cycle after reset: setup %0d, %0d waits, pslverr %0d",
            result.setup,
            result.waits,
            result.slverr
            ));
      env.read_reg("JET_THR", value);
      check(value == threshold, $sformatf(
            "JET_THR %0d after a write in the first cycle, expected %0d", value, threshold));
    end else if (access == FIRST_READ) begin
      env.apb.read(env.address("ID"), value, result);
      check(
          result.setup == released + 2 && result.waits == 0 && !result.slverr && value == ID_VALUE,
          $sformatf(
          "read in the first cycle after reset: setup %0d, %0d waits, pslverr %0d, data %08h",
          result.setup,
          result.waits,
          result.slverr,
          value
          ));
    end
    env.wait_sent(stims[0]);
    if (cycles >= 3) begin
      check(stims[0].slot.word0[0] == released + 2, $sformatf(
            "bench: the first frame after reset starts in cycle %0d, not %0d",
            stims[0].slot.word0[0],
            released + 2
            ));
    end

    // collect lasts 16 cycles from the first good frame, so the second or third tick after it
    // is the first one read, and every tick from then on has its frame
    env.wait_sent(stims[RESTART_TICKS-1]);
    env.wait_received(stims[RESTART_TICKS-1].slot);
    foreach (stims[i]) begin
      if (first_read < 0 && stims[i].slot.received) first_read = i;
      if (first_read >= 0) begin
        check(stims[i].slot.received, $sformatf(
              "no frame for tick %04h after reset", stims[i].slot.tick));
      end
    end
    check(first_read == 2 || first_read == 3, $sformatf(
          "the first frame after reset is for tick %0d after the first good frame, expected 2 or 3",
          first_read
          ));
    next_tick = stims[0].slot.tick + 16'h0100;
  endtask

  task check_status(bit [31:0] mask, bit [31:0] expected, string when);
    bit [31:0] value;
    env.read_reg("STATUS", value);
    check((value & mask) == expected, $sformatf(
          "%s: STATUS %08h, expected %08h in the bits %08h", when, value, expected, mask));
  endtask

  // a stimulus of the running traffic, and the cycle at the given offset from its t_T
  task pick_cycle(int offset, output longint target);
    wv_stim stim = new();
    env.queue(stim);
    env.wait_sent(stim);
    target = stim.slot.t_cycle + offset;
  endtask

  virtual task body();
    int offsets[$] = '{-14, -13, -7, -1, 0, 2, 3, 8, 14, 21, 22, 29};
    wv_coef_set set = new();
    wv_apb_result_t result;
    longint target;
    bit [31:0] value;

    set.fill_physical(env.rng);
    env.configure(set);
    env.start_traffic(16'h1000);
    env.wait_cycles(16 * 8);

    // reset at points spread over a tick, out of run and in run
    foreach (offsets[i]) begin
      pick_cycle(offsets[i], target);
      env.wait_until(target - 1);
      reset_and_restart(1 + i % 6, i % 3);
      check_status(32'h03FF_0000, 32'h0, $sformatf("after the reset at t + %0d", offsets[i]));
      env.wait_cycles(16 * 2);
    end

    // reset while a commit is pending: no commit survives
    set.fill_physical(env.rng);
    env.write_coefficients(set);
    env.commit(result);
    env.wait_cycles(16 * 3);
    check_status(32'h03FF_0000, 32'h0201_0000, "before the pending commit");
    set.fill_physical(env.rng);
    env.write_coefficients(set);
    pick_cycle(5, target);
    env.wait_until(target - 1);
    env.commit(result);
    env.read_reg("STATUS", value);
    check(value[24], "the commit before the reset is not pending");
    reset_and_restart(3, FIRST_READ);
    check_status(32'h03FF_0003, 32'h0000_0002, "after the reset during a pending commit");
    env.wait_cycles(16 * 3);
    set.fill_physical(env.rng);
    env.write_coefficients(set);
    env.commit(result);
    env.wait_cycles(16 * 4);
    check_status(32'h03FF_0000, 32'h0201_0000, "after the first commit since reset");

    // reset during a spy capture
    if (env.spy_enable) begin
      env.write_reg("SPY_CTRL", {23'h0, 1'b1, 1'b0, 3'd7, 4'd8});
      env.wait_cycles(16 * 2);
      env.read_reg("SPY_CTRL", value);
      check(value[16] && !value[17], $sformatf("SPY_CTRL %08h, a capture should be running", value
            ));
      reset_and_restart(2, FIRST_WRITE);
      env.read_reg("SPY_CTRL", value);
      check(value == 32'h0, $sformatf("SPY_CTRL %08h after the reset, expected 0", value));
      env.write_reg("SPY_CTRL", {23'h0, 1'b1, 1'b0, 3'd0, 4'd0});
      for (int poll = 0; poll < 16; poll++) begin
        env.wait_cycles(8);
        env.read_reg("SPY_CTRL", value);
        if (value[17]) break;
      end
      check(value[17] && !value[16], $sformatf(
            "SPY_CTRL %08h, the capture after the reset did not finish", value));
    end
    env.wait_cycles(16 * 2);
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_reset_traffic test = new();
  tests.push_back(test);
end
