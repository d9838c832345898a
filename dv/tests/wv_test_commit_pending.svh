class wv_test_commit_pending extends wv_test;

  function new();
    super.new("commit_pending");
  endfunction

  // STATUS fields that the model knows
  task check_status(string when);
    wv_apb_result_t result;
    bit [31:0] value;
    bit known;
    bit pending;
    int epoch;
    env.apb.read(env.address("STATUS"), value, result);
    pending = env.model.pending_at(result.setup, known);
    epoch   = env.model.epoch_at(result.setup - 1);
    check(known && epoch != UNKNOWN, $sformatf("%s: the model cannot tell the commit state", when));
    check(value[24] == pending, $sformatf(
          "%s: STATUS.COMMIT_PENDING %0d in cycle %0d, expected %0d",
          when,
          value[24],
          result.setup,
          pending
          ));
    check(value[23:16] == 8'(epoch), $sformatf(
          "%s: STATUS epoch %0d in cycle %0d, expected %0d", when, value[23:16], result.setup, epoch
          ));
    check(value[25] == (epoch > 0), $sformatf(
          "%s: STATUS.CONFIGURED %0d, expected %0d", when, value[25], epoch > 0));
  endtask

  // a tower whose E shows in the frame: a lone deposit at (7, 9)
  function wv_towers make_towers();
    wv_towers towers = new();
    towers.clear();
    towers.set(7, 9, 4000, 3000);
    towers.set(11, 4, 2500, 2500);
    towers.set(4, 12, 3000, 1000);
    return towers;
  endfunction

  function bit [31:0] gain(int value);
    return {2'b00, 14'd0, 2'b00, 14'(value)};
  endfunction

  virtual task body();
    wv_coef_set set = new();
    wv_apb_result_t result;
    wv_apb_result_t held;
    bit [31:0] value;
    int gain_value = 8192;

    // not in run: the copy follows the request at once
    set.identity();
    env.write_coefficients(set);
    env.commit(result);
    check_status("idle, after the commit");
    check_status("idle, two cycles later");
    env.apb.write(env.address("COEF_A", 7, 9), gain(6000), result);
    check(result.waits == 0, "idle: staging write after a commit was held");
    env.commit(result);
    env.commit(held);
    check(held.waits == 0, "idle: second commit was held");
    check_status("idle, after two commits");

    env.template = make_towers();
    env.fill = env.FILL_TEMPLATE;
    env.write_reg("JET_THR", 1);
    env.write_reg("EG_THR", 1);
    env.write_reg("EM_CUT", 0);
    env.start_traffic(16'h7FF8);
    env.wait_cycles(16 * 6);

    // in run: a commit request in every cycle of the tick, followed back to back by a staging write
    for (int phase = 0; phase < 16; phase++) begin
      wv_stim stim = new();
      longint target;
      env.queue(stim);
      env.wait_sent(stim);
      target = stim.slot.t_cycle - 12 + phase;
      env.wait_until(target - 1);
      env.commit(result);
      gain_value = gain_value == 8192 ? 12000 : 8192;
      env.apb.write(env.address("COEF_A", 7, 9), gain(gain_value), held);
      check(env.model.copy_cycle(result.done) != UNKNOWN, $sformatf(
            "phase %0d: the model cannot tell the copy cycle", phase));
      check_status($sformatf("phase %0d, after the held write", phase));
      env.wait_cycles(16 * 2);
      check_status($sformatf("phase %0d, later", phase));
    end

    // a second commit right after a commit, and a staging write behind it
    for (int phase = 0; phase < 16; phase += 3) begin
      wv_stim stim = new();
      longint target;
      env.queue(stim);
      env.wait_sent(stim);
      target = stim.slot.t_cycle - 12 + phase;
      env.apb.write(env.address("COEF_A", 7, 9), gain(5000 + 1000 * phase), result);
      env.wait_until(target - 1);
      env.commit(result);
      env.commit(held);
      check(env.model.copy_cycle(result.done) != UNKNOWN && env.model.copy_cycle(held.done
            ) != UNKNOWN, $sformatf("phase %0d: the model cannot tell the copy cycles", phase));
      env.apb.write(env.address("COEF_A", 7, 9), gain(9000 + 700 * phase), result);
      check_status($sformatf("phase %0d, second commit", phase));
      env.wait_cycles(16 * 3);
      check_status($sformatf("phase %0d, both copied", phase));
    end

    // reads are never held, STATUS and the staging window during a pending commit
    for (int phase = 0; phase < 16; phase += 4) begin
      wv_stim stim = new();
      longint target;
      env.queue(stim);
      env.wait_sent(stim);
      target = stim.slot.t_cycle - 12 + phase;
      env.wait_until(target - 1);
      env.commit(result);
      check_status($sformatf("phase %0d, pending", phase));
      env.apb.read(env.address("COEF_A", 7, 9), value, held);
      env.apb.read(env.address("JET_THR"), value, held);
      check_status($sformatf("phase %0d, pending later", phase));
      env.wait_cycles(16 * 2);
    end

    // the write held last is carried by the next commit
    env.commit(result);
    env.wait_cycles(16 * 3);
    check_status("end");

    // one commit a tick until the epoch wraps, configured stays set
    for (int i = 0; i < 260; i++) begin
      if (i % 64 == 0) env.apb.write(env.address("COEF_A", 7, 9), gain(7000 + 10 * i), result);
      env.commit(result);
    end
    env.wait_cycles(16 * 3);
    check_status("after the epoch wrapped");
  endtask

endclass

initial begin
  static wv_test_commit_pending test = new();
  tests.push_back(test);
end
