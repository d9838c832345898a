class wv_pf_test_reset_phase extends wv_pf_test;

  function new();
    super.new("reset_phase");
    max_cycles = 300000;
  endfunction

  task expect_done(wv_pf_apb_request request);
    env.wait_done(request);
    check(request.result.completed && request.result.done == env.normal_from + 1, $sformatf(
          "reset_phase: transfer open across reset completed in cycle %0d, expected %0d",
          request.result.done,
          env.normal_from + 1
          ));
  endtask

  virtual task body();
    wv_pf_apb_request request;
    bit [31:0] value;
    int checked;
    env.start_traffic(0, 0, -17, -1);
    env.wait_cycles(120);
    for (int delta = -16; delta < 40; delta++) begin
      longint s = env.next_calo_start(env.now() + 30);
      longint p = env.pass_start(s);
      int length = env.rng.range(1, 3);
      request = null;
      env.wait_until(p + delta - 1);
      case (env.rng.below(
          4
      ))
        0: request = env.apb.start(0, counter_address(env.rng.below(COUNTERS)), '0);
        1: request = env.apb.start(1, setting_address(env.rng.below(SETTINGS)), env.rng.bits(32));
        default: ;
      endcase
      env.wait_until(p + delta);
      env.reset_dut(length);
      if (request != null) begin
        expect_done(request);
      end else if (env.rng.chance(50)) begin
        env.read_reg(REG_STATUS, value);
      end else begin
        env.write_setting(env.rng.below(SETTINGS), env.rng.bits(32));
      end
      checked = env.tx_checker.frames_checked;
      env.wait_cycles(WORDS * 6 + env.latency + env.rng.below(WORDS));
      check(env.tx_checker.frames_checked >= checked + 3, $sformatf(
            "reset_phase: %0d frames checked after the reset %0d cycles from a pass start",
            env.tx_checker.frames_checked - checked,
            delta
            ));
      env.check_counters();
    end
    env.drain();
    check(env.resets == 56, $sformatf("reset_phase: %0d resets", env.resets));
  endtask

endclass

initial begin
  static wv_pf_test_reset_phase test = new();
  tests.push_back(test);
end
