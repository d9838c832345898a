// commits around the first row 0 after a realign, and in idle and collect before it
class wv_test_commit_restart extends wv_test;

  localparam int COLLECT = 1;

  wv_coef_set set;

  function new();
    super.new("commit_restart");
  endfunction

  // aS of a tower, with aC at zero
  function bit [31:0] gain(int value);
    return {18'h0, 14'(value)};
  endfunction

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
    check(value[24] == pending && value[23:16] == 8'(epoch), $sformatf(
          "%s: STATUS %08h in cycle %0d, expected epoch %0d, pending %0d",
          when,
          value,
          result.setup,
          epoch,
          pending
          ));
  endtask

  // a commit whose access cycle is the given offset from the first row 0 of the next run, then a
  // staging write behind it
  task commit_near_start(int offset, bit second_commit);
    wv_apb_result_t result;
    wv_apb_result_t held;
    longint row0;
    int waited = 0;
    string when = $sformatf("commit %0d cycles from the first row 0", offset);
    env.write_reg("COEF_A", gain(env.rng.range(9000, 16000)), 6, 6);
    env.write_reg("CTRL", 32'h0000_01FF);
    while (!(env.align.state == COLLECT && env.align.first_row0 >= 0) && waited < 200) begin
      env.wait_cycles(1);
      waited++;
    end
    row0 = env.align.first_row0;
    check(row0 >= 0 && row0 + offset - 1 >= env.now(), $sformatf(
          "%s: the first row 0 is not known in time", when));
    if (row0 < 0 || row0 + offset - 1 < env.now()) return;
    env.wait_until(row0 + offset - 1);
    env.commit(result);
    check(result.done == row0 + offset, $sformatf(
          "%s: completed in cycle %0d, planned for %0d", when, result.done, row0 + offset));
    if (second_commit) begin
      when = {when, ", a second commit behind it"};
      env.commit(held);
    end else begin
      env.apb.write(env.address("COEF_A", 6, 6), gain(env.rng.range(1000, 4000)), held);
    end
    env.wait_cycles(4);
    check_status(when);
    env.wait_cycles(16 * 4);
    check_status({when, ", later"});
  endtask

  // a realign during a tick ends the run with it, and a commit follows near the end of that tick
  task commit_near_exit(int offset);
    wv_apb_result_t result;
    wv_apb_result_t held;
    wv_stim stim = new();
    longint t;
    string when = $sformatf("commit at t + %0d of the tick that ends the run", offset);
    env.write_reg("COEF_A", gain(env.rng.range(9000, 16000)), 6, 6);
    env.queue(stim);
    env.wait_sent(stim);
    t = stim.slot.t_cycle;
    env.wait_until(t - 7);
    env.write_reg("CTRL", 32'h0000_01FF);
    env.wait_until(t + offset - 1);
    env.commit(result);
    check(result.done == t + offset, $sformatf(
          "%s: completed in cycle %0d, planned for %0d", when, result.done, t + offset));
    env.apb.write(env.address("COEF_A", 6, 6), gain(env.rng.range(1000, 4000)), held);
    env.wait_cycles(4);
    check_status(when);
    env.wait_cycles(16 * 6);
    check_status({when, ", later"});
  endtask

  // back-to-back commits from the end of a run to the start of the next: from a commit held to the
  // copy cycle on, each one completes in the copy cycle of the one before
  task commit_stream(int count);
    wv_apb_result_t result;
    wv_stim stim = new();
    longint t;
    string when = $sformatf("%0d back-to-back commits across a restart", count);
    env.queue(stim);
    env.wait_sent(stim);
    t = stim.slot.t_cycle;
    env.wait_until(t - 9);
    env.write_reg("CTRL", 32'h0000_01FF);
    env.wait_until(t - 5);
    for (int i = 0; i < count; i++) env.commit(result);
    env.apb.write(env.address("COEF_A", 6, 6), gain(env.rng.range(1000, 4000)), result);
    env.wait_cycles(4);
    check_status(when);
    env.wait_cycles(16 * 6);
    check_status({when, ", later"});
  endtask

  // a commit in idle or collect, well before the run starts
  task commit_out_of_run(int delay);
    wv_apb_result_t result;
    string when = $sformatf("commit %0d cycles after a realign", delay);
    env.write_reg("CTRL", 32'h0000_01FF);
    env.wait_cycles(delay);
    env.commit(result);
    env.wait_cycles(3);
    check_status(when);
    env.wait_cycles(16 * 5);
    check_status({when, ", later"});
  endtask

  task start();
    set = new();
    set.fill_physical(env.rng);
    env.configure(set);
    env.write_reg("JET_THR", 200);

    // a deposit on the tower whose coefficient the commits change
    env.template = new();
    env.template.fill_random(env.rng, 0, 200);
    env.template.set(6, 6, 20000, 1500);
    env.template.set(10, 9, 8000, 3000);
    env.fill = env.FILL_TEMPLATE;
    env.start_traffic(16'(env.rng.below(65536)));
    env.wait_cycles(16 * 6);
  endtask

  virtual task body();
    start();
    for (int offset = -3; offset <= 2; offset++) commit_near_start(offset, 0);
    for (int offset = -2; offset <= 0; offset++) commit_near_start(offset, 1);
    for (int offset = 0; offset <= 5; offset++) commit_near_exit(offset);
    for (int i = 0; i < 4; i++) commit_out_of_run(env.rng.range(0, 40));
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_commit_restart test = new();
  tests.push_back(test);
end
