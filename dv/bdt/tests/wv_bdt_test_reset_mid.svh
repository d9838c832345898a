// reset in every input slot and output word of a frame, and commits right after reset
class wv_bdt_test_reset_mid extends wv_bdt_directed_test;

  function new();
    super.new("reset_mid");
    max_cycles = 150000;
  endfunction

  function longint push_three();
    longint s;
    void'(push_frame_at(lane_free() + 2, env.stim.random_frame()));
    s = push_frame_at(lane_free(), env.stim.random_frame());
    void'(push_frame_at(lane_free(), env.stim.random_frame()));
    return s;
  endfunction

  task reconfigure();
    env.set_scoring(env.rng.range(-500, 500), env.rng.range(-500, 500), 5, 5);
    env.configure(wanted);
  endtask

  task first_cycle_read();
    wv_bdt_apb_request request;
    start_at(env.normal_from, 0, REG_STATUS, '0, request);
    env.wait_done(request);
    check(request.result.done == env.normal_from + 1 && request.result.rdata == 32'h0, $sformatf(
          "STATUS read with setup in cycle %0d, the first out of reset: %08h in cycle %0d",
          env.normal_from,
          request.result.rdata,
          request.result.done
          ));
  endtask

  // frames cut by reset start back-dated
  task count_after_reset(string what);
    int frames = 0;
    int framing = 0;
    bit [31:0] value;
    foreach (plan_first[i]) begin
      if (plan_last[i] < env.normal_from) continue;
      frames++;
      if (plan_first[i] < env.normal_from) framing++;
    end
    plan_reset();
    settle();
    env.read_reg(counter_address(FRAMES_IN), value);
    check(value == frames, $sformatf(
          "%s: FRAMES_IN %0d after reset, expected %0d", what, value, frames));
    env.read_reg(counter_address(FRAMING_ERR), value);
    check(value == framing, $sformatf(
          "%s: FRAMING_ERR %0d after reset, expected %0d", what, value, framing));
  endtask

  // reset in a slot of the middle frame, optionally with a write open across it
  task cut_input(int position, int length, bit configured, bit open_write);
    wv_bdt_apb_request request;
    longint s;
    string what = $sformatf("reset of %0d cycles in slot %0d", length, position);
    settle();
    if (configured) reconfigure();
    s = push_three();
    if (open_write) start_at(s + position - 1, 1, REG_TX_LANE_ID, 32'(env.rng.next64()), request);
    env.wait_until(s + position);
    env.reset_dut(length);
    if (open_write) begin
      env.wait_done(request);
      check(request.result.done == env.normal_from + 1, $sformatf(
            "%s: TX_LANE_ID write open across reset completed in cycle %0d, expected %0d",
            what,
            request.result.done,
            env.normal_from + 1
            ));
    end else begin
      first_cycle_read();
    end
    count_after_reset(what);
  endtask

  task cut_output(int word, int length, bit configured);
    longint s;
    settle();
    if (configured) reconfigure();
    s = push_frame_at(lane_free() + 2, env.stim.random_frame());
    void'(push_frame_at(lane_free(), env.stim.random_frame()));
    env.wait_until(s + WORDS - 1 + LATENCY + word);
    env.reset_dut(length);
    first_cycle_read();
    count_after_reset($sformatf("reset of %0d cycles at output word %0d", length, word));
  endtask

  // reset right after a frame, then a commit with no traffic
  task commit_after_reset(int delay, bit reads);
    longint s;
    longint w;
    longint u;
    longint e;
    longint done;
    int frames;
    settle();
    s = push_frame_at(lane_free() + 2, env.stim.random_frame());
    env.wait_until(s + WORDS);
    env.reset_dut(1);
    plan_reset();
    // The staging copy is unknown after reset. No frame starts before a whole forest is written
    // and committed again, so the reference model may take any known contents for this commit.
    env.model.staging = wanted.copy();
    frames = env.model.stat("frames");
    w = env.normal_from + 1 + delay;
    commit_at(w, u, e);
    check(u == w + 1 && e == u, $sformatf(
          "bench: commit of cycle %0d after reset with no traffic: rule gives u %0d, e %0d", w, u, e
          ));
    if (reads) begin
      status_at(w + 1, w, u, e, 0);
      status_at(w + 3, w, u, e, 0);
    end else begin
      held_write_at(w + 1, bias_address(0), next_bias(0), w, e, done);
    end
    check(env.model.stat("frames") == frames,
          "bench: a frame started prior the forest was written again");
  endtask

  virtual task body();
    int delays[$];
    wanted = env.random_forest();
    reconfigure();
    for (int position = 0; position < WORDS; position++) begin
      cut_input(position, 1 + position % 4, position % 5 == 0, position % 3 == 1);
    end
    for (int word = 0; word < WORDS; word++) cut_output(word, 1 + word % 4, word % 5 == 0);
    delays = {0, 1, 2, env.depth, env.depth + 4, env.depth + 8};
    foreach (delays[i]) commit_after_reset(delays[i], i % 2);
    reconfigure();
    repeat (4) void'(push_frame_at(lane_free(), env.stim.random_frame()));
    env.drain();
    env.check_counters();
    check(env.resets == 2 * WORDS + delays.size() && env.model.stat("back-dated"
          ) > 0 && env.model.stat("scored") > 0, $sformatf(
          "reset_mid: %0d resets, %0d back-dated and %0d scored frames",
          env.resets,
          env.model.stat(
              "back-dated"
          ),
          env.model.stat(
              "scored"
          )
          ));
  endtask

endclass

initial begin
  static wv_bdt_test_reset_mid test = new();
  tests.push_back(test);
end
