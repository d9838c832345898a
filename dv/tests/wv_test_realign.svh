// CTRL.REALIGN in run at every phase of a tick, and while the aligner collects
class wv_test_realign extends wv_align_test;
  function new();
    super.new("realign");
  endfunction

  virtual task body();
    int skews  [LANES];
    int frames;
    foreach (skews[k]) skews[k] = env.rng.range(0, 8);
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    env.wait_cycles(16 * 8);

    // in run: the tick in flight completes, then start-up runs again
    for (int phase = 0; phase < 20; phase += 3) begin
      int starts = env.align.starts;
      while (env.align.state != env.align.RUN) env.wait_cycles(1);
      env.wait_until(env.align.row0 + 16 + phase);
      env.write_reg("CTRL", 32'h0000_01FF);
      frames = env.model.frames_checked;
      env.wait_cycles(16 * 6);
      expect_model(env.align.starts == starts + 1, $sformatf(
                   "phase %0d: start-up again after the realign", phase));
      check(env.model.frames_checked > frames, $sformatf(
            "phase %0d: frames after the realign", phase));
    end

    // in collect: idle from the cycle after the write, and start-up again
    while (env.align.state != env.align.RUN) env.wait_cycles(1);
    env.write_reg("CTRL", 32'h0000_01FF);
    while (env.align.state != env.align.COLLECT) env.wait_cycles(1);
    env.wait_cycles(4);
    begin
      int starts = env.align.starts;
      env.write_reg("CTRL", 32'h0000_01FF);
      env.wait_cycles(16 * 6);
      expect_model(env.align.starts == starts + 1, "start-up again after a realign in collect");
    end
    end_run();
  endtask
endclass

initial begin
  static wv_test_realign test = new();
  tests.push_back(test);
end
