class wv_bdt_test_counters extends wv_bdt_test;

  localparam int LEAD = 20;
  localparam int STRAY_TARGET = 65536 + 40;

  function new();
    super.new("counters");
    max_cycles = 150000;
  endfunction

  // frames for one event of the counter
  function longint plan(int counter);
    longint f = env.now() + LEAD;
    longint c = f + WORDS - 1;
    wv_bdt_fault fault = new();
    env.lane.push_idle(LEAD);
    case (counter)
      CRC_ERR: fault = env.stim.make_fault(FAULT_CRC);
      FRAMING_ERR: fault = env.stim.make_fault(FAULT_HOLE);
      STRAYS: fault.strays = 3;
      LOST_FRAMES: fault = env.stim.make_fault(FAULT_EARLY_NEXT);
      default: ;
    endcase
    env.lane.push_frame(env.stim.random_frame(), fault);
    if (counter == LOST_FRAMES) env.lane.push_frame(env.stim.random_frame());
    case (counter)
      FRAMES_IN: return f + 1;
      FRAMES_OUT: return c + LATENCY;
      STRAYS: return c + 2;
      JET_PASSES, EG_PASSES: return c + LATENCY + WORDS - 1;
      default: return c + 1;
    endcase
  endfunction

  task quiet();
    env.drain();
    env.wait_cycles(env.depth + 10);
  endtask

  task read_around(int counter, int offset);
    bit [31:0] value;
    longint event_cycle;
    quiet();
    event_cycle = plan(counter);
    env.wait_until(event_cycle + offset);
    env.read_reg(counter_address(counter), value);
  endtask

  task clear_around(int counter, int offset);
    bit [31:0] value;
    longint event_cycle;
    wv_bdt_apb_result_t result;
    quiet();
    event_cycle = plan(counter);
    env.wait_until(event_cycle + offset - 1);
    env.write(REG_CTRL, CTRL_COUNT_CLEAR, result);
    check(result.done == event_cycle + offset, $sformatf(
          "counters: clear completed in cycle %0d, planned for %0d", result.done,
          event_cycle + offset));
    env.read_reg(counter_address(counter), value);
  endtask

  task saturate_strays();
    bit [31:0] value;
    quiet();
    while (env.model.stat("strays") < STRAY_TARGET) begin
      if (env.lane.queued() < 512) begin
        repeat (1024) env.lane.push_word({4'hF, 60'(env.rng.next64())}, 4'(env.rng.next64()));
      end
      env.wait_cycles(256);
    end
    env.read_reg(counter_address(STRAYS), value);
    env.drain();
    env.check_counters();
    check(env.model.counters[STRAYS] == counter_limit(STRAYS), $sformatf(
          "counters: STRAYS at %0d, not saturated", env.model.counters[STRAYS]));
  endtask

  virtual task body();
    // every candidate with its valid bit set passes
    env.set_scoring(-131072, -131072, 0, 0);
    env.configure(env.random_forest());
    for (int counter = 0; counter < COUNTERS; counter++) begin
      for (int offset = -2; offset <= 2; offset++) read_around(counter, offset);
      for (int offset = -1; offset <= 1; offset++) clear_around(counter, offset);
    end
    for (int counter = 0; counter < COUNTERS; counter++) begin
      check(env.model.stat({"clear with ", counter_name(counter)}) > 0, $sformatf(
            "counters: no clear in the cycle of a %s event", counter_name(counter)));
    end
    saturate_strays();
  endtask

endclass

initial begin
  static wv_bdt_test_counters test = new();
  tests.push_back(test);
end
