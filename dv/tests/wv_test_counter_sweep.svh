// counters read in every cycle around their events, each read against the exact count
class wv_test_counter_sweep extends wv_align_test;

  string names[$];
  int lanes[$];
  longint setups[$];
  bit [31:0] values[$];

  function new();
    super.new("counter_sweep");
  endfunction

  // back-to-back reads of one counter from the given cycle, on even or odd cycles
  task sweep(string name, int lane, longint first, int cycles, bit odd);
    longint stop = first + cycles;
    env.wait_until(first - 1 + odd);
    while (env.now() < stop) begin
      wv_apb_result_t result;
      bit [31:0] value;
      env.apb.read(env.address(name, lane), value, result);
      names.push_back(name);
      lanes.push_back(lane);
      setups.push_back(result.setup);
      values.push_back(value);
    end
  endtask

  // an event of the end of cycle c is seen by a read whose setup cycle is c + 1 or later
  task judge(string when);
    env.wait_cycles(WORDS + 4);
    foreach (setups[i]) begin
      bit ambiguous;
      int unsigned expected = env.model.counter_value(
          names[i], lanes[i] < 0 ? 0 : lanes[i], setups[i], ambiguous
      );
      check(values[i] == expected, $sformatf(
            "%s: %s[%0d] %0d in cycle %0d, expected %0d",
            when,
            names[i],
            lanes[i],
            values[i],
            setups[i],
            expected
            ));
    end
    note($sformatf(
         "%s: %0d reads, %0d in cycle %0d, %0d in cycle %0d",
         when,
         setups.size(),
         values[0],
         setups[0],
         values[values.size()-1],
         setups[setups.size()-1]
         ));
    names.delete();
    lanes.delete();
    setups.delete();
    values.delete();
  endtask

  // one faulty tick on a lane, and the counter of its event read around t + 3
  task lane_event(string name, wv_lane_fault fault, bit odd);
    int lane = env.rng.below(LANES);
    wv_stim stims[$];
    for (int i = 0; i < 3; i++) stims.push_back(stim_with(i == 1 ? lane : -1, fault));
    foreach (stims[i]) env.queue(stims[i]);
    env.wait_sent(stims[1]);
    sweep(name, lane, stims[1].slot.t_cycle - 4, 14, odd);
    env.wait_cycles(16 * 4);
    judge($sformatf("%s of lane %0d", name, lane));
  endtask

  virtual task body();
    int skews[LANES];
    foreach (skews[k]) skews[k] = env.rng.range(0, 5);
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    env.wait_cycles(16 * 8);
    for (int odd = 0; odd < 2; odd++) begin
      wv_stim stim = new();
      wv_lane_fault bad_id = new();
      bad_id.lane_id = env.rng.range(8, 15);
      lane_event("SLIP", offset_fault(5), odd);
      lane_event("CRC_ERR", wv_lane_fault::bit_error(env.rng.range(0, 15), env.rng.range(0, 63)),
                 odd);
      lane_event("FRAMING_ERR", bad_id, odd);

      // a new tick number on every lane is adopted
      stim.tick_given = 1;
      stim.tick = env.next_tick + 16'h0100;
      env.queue(stim);
      env.wait_sent(stim);
      sweep("ADOPTIONS", -1, stim.slot.t_cycle - 4, 14, odd);
      env.wait_cycles(16 * 4);
      judge("ADOPTIONS");

      // frames leave every 16 cycles
      sweep("FRAMES_SENT", -1, env.now() + 2, 40, odd);
      judge("FRAMES_SENT");
    end
    expect_model(env.align.adoptions == 2, "two adoptions");
    end_run();
  endtask

endclass

initial begin
  static wv_test_counter_sweep test = new();
  tests.push_back(test);
end
