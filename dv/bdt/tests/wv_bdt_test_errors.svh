class wv_bdt_test_errors extends wv_bdt_test;

  localparam int REPEATS = 4;

  function new();
    super.new("errors");
  endfunction

  virtual task body();
    bit [31:0] value;
    wv_bdt_fault_kind_e kinds[$];
    env.set_scoring(env.rng.range(-2000, 2000), env.rng.range(-2000, 2000), 5, 5);
    env.configure(env.random_forest());
    for (int i = 0; i < REPEATS; i++) begin
      for (int kind = 1; kind < FAULT_KINDS; kind++) kinds.push_back(wv_bdt_fault_kind_e'(kind));
    end
    for (int i = kinds.size() - 1; i > 0; i--) begin
      int j = env.rng.below(i + 1);
      wv_bdt_fault_kind_e kind = kinds[i];
      kinds[i] = kinds[j];
      kinds[j] = kind;
    end
    foreach (kinds[i]) begin
      wv_bdt_fault fault = env.stim.make_fault(kinds[i]);
      env.lane.push_idle(env.rng.range(0, 2));
      env.lane.push_frame(env.stim.random_frame(), fault);
      // the next frame follows at once, so that its word 0 lands in this frame's last slot
      if (kinds[i] == FAULT_EARLY_NEXT) env.lane.push_frame(env.stim.random_frame());
      if (env.rng.chance(50)) begin
        env.lane.push_idle(env.rng.range(0, 2));
        env.lane.push_frame(env.stim.random_frame());
      end
    end
    while (env.lane.queued() > 0) env.read_reg(counter_address(env.rng.below(COUNTERS)), value);
    env.drain();
    env.check_counters();
    check(env.model.stat("good") > 0 && env.model.stat("CRC error") > 0 &&
          env.model.stat("framing error") > 0 && env.model.stat("lane-ID error") > 0 &&
          env.model.stat("lost") > 0 && env.model.stat("strays") > 0 &&
          env.model.stat("back-dated") > 0, $sformatf(
          "errors: good %0d, CRC %0d, framing %0d, lane ID %0d, lost %0d, strays %0d, back-dated %0d",
          env.model.stat("good"),
          env.model.stat("CRC error"),
          env.model.stat("framing error"),
          env.model.stat("lane-ID error"),
          env.model.stat("lost"),
          env.model.stat("strays"),
          env.model.stat("back-dated")
          ));
  endtask

endclass

initial begin
  static wv_bdt_test_errors test = new();
  tests.push_back(test);
end
