class wv_bdt_test_reset_traffic extends wv_bdt_test;

  localparam int ROUNDS = 6;

  function new();
    super.new("reset_traffic");
  endfunction

  // word 0 or a later word of a frame in the first cycle after a reset that starts now
  function void first_word_after_reset(int length);
    wv_bdt_frame frame = env.stim.random_frame();
    int first = env.rng.chance(50) ? 0 : env.rng.range(1, WORDS - 1);
    env.lane.flush();
    env.lane.push_idle(length + 2);
    for (int w = first; w < WORDS; w++) env.lane.push_word(frame.data[w], frame.sideband[w]);
  endfunction

  task expect_done_after_reset(wv_bdt_apb_request request, string what);
    env.wait_done(request);
    check(request.result.completed && request.result.done == env.normal_from + 1, $sformatf(
          "reset_traffic: %s completed in cycle %0d, expected %0d (block out of reset in %0d)",
          what,
          request.result.done,
          env.normal_from + 1,
          env.normal_from
          ));
  endtask

  virtual task body();
    bit [31:0] value;
    wv_bdt_apb_result_t result;
    wv_bdt_apb_request request;
    wv_bdt_forest forest = env.random_forest();
    env.set_scoring(0, 0, 5, 5);
    env.configure(forest);
    env.start_traffic(0, 1, 5);
    for (int round = 0; round < ROUNDS; round++) begin
      int length = env.rng.range(1, 5);
      env.wait_cycles(env.rng.range(20, 60));
      case (round % 3)
        0: begin
          first_word_after_reset(length);
          env.reset_dut(length);
          // a second reset in the first cycle out of the first
          if (env.rng.chance(50)) begin
            first_word_after_reset(length);
            env.reset_dut(length);
          end
          env.read_reg(REG_STATUS, value);
        end
        1: begin
          env.write_reg(REG_RX_LANE_ID, {28'h0, env.stim.lane_id});
          if (env.rng.chance(50)) request = env.apb.start(1, REG_TX_LANE_ID, 32'(env.rng.next64()));
          else request = env.apb.start(0, REG_RX_LANE_ID, '0);
          env.wait_cycles(env.rng.below(2));
          first_word_after_reset(length);
          env.reset_dut(length);
          expect_done_after_reset(request, "transfer open across reset");
          env.read_reg(REG_TX_LANE_ID, value);
        end
        default: begin
          env.commit(result);
          request = env.apb.start(1, leaf_address(0, 0, 0), forest.leaf_word(0, 0, 0));
          env.wait_cycles(3);
          env.reset_dut(length);
          expect_done_after_reset(request, "staging write held by a commit across reset");
          env.read_reg(leaf_address(0, 0, 0), value);
        end
      endcase
      env.read_reg(counter_address(FRAMES_IN), value);
      env.wait_cycles(env.rng.range(0, 40));
      env.set_scoring(env.rng.range(-500, 500), env.rng.range(-500, 500), 5, 5);
      env.configure(forest);
      env.wait_cycles(WORDS * 4);
    end
    env.drain();
    env.check_counters();
    check(env.resets >= ROUNDS && env.model.stat("scored") >= 20, $sformatf(
          "reset_traffic: %0d resets and %0d scored frames", env.resets, env.model.stat("scored")));
  endtask

endclass

initial begin
  static wv_bdt_test_reset_traffic test = new();
  tests.push_back(test);
end
