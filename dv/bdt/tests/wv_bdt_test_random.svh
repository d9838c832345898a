class wv_bdt_test_random extends wv_bdt_test;

  localparam int ROUNDS = 6;

  function new();
    super.new("random");
  endfunction

  task write_staging_word(wv_bdt_forest fresh);
    int c = env.rng.below(CLASSES);
    int t = env.rng.below(env.trees);
    case (env.rng.below(5))
      0, 1: begin
        int n = env.rng.below(fresh.nodes());
        env.write_reg(node_address(c, t, n), fresh.node_word(c, t, n));
      end
      2, 3: begin
        int j = env.rng.below(fresh.leaves());
        env.write_reg(leaf_address(c, t, j), fresh.leaf_word(c, t, j));
      end
      default: env.write_reg(bias_address(c), {16'h0, fresh.bias[c]});
    endcase
  endtask

  task read_staging_word();
    bit [31:0] value;
    int c = env.rng.below(CLASSES);
    int t = env.rng.below(env.trees);
    if (env.rng.chance(50)) env.read_reg(node_address(c, t, env.rng.below((1 << env.depth) - 1)), value);
    else env.read_reg(leaf_address(c, t, env.rng.below(1 << env.depth)), value);
  endtask

  task random_access(wv_bdt_forest fresh);
    bit [31:0] value;
    case (env.rng.below(10))
      0: env.read_reg(REG_STATUS, value);
      1: env.read_reg(counter_address(env.rng.below(COUNTERS)), value);
      2: env.write_reg(REG_JET_PASS_THR, env.rng.range(-4000, 4000) & 32'h3_FFFF);
      3: env.write_reg(REG_EG_PASS_THR, env.rng.range(-4000, 4000) & 32'h3_FFFF);
      4: env.write_reg(env.rng.chance(50) ? REG_JET_SHIFT : REG_EG_SHIFT, env.rng.below(16));
      5: env.write_reg(REG_TX_LANE_ID, 32'(env.rng.next64()));
      6: read_staging_word();
      7: write_staging_word(fresh);
      8: env.wait_cycles(env.rng.range(1, 24));
      default: begin
        // frames already sent with the old lane ID come out as lane-ID errors
        if (env.rng.chance(20)) begin
          env.stim.lane_id = 4'(env.rng.next64());
          env.write_reg(REG_RX_LANE_ID, {28'h0, env.stim.lane_id});
        end else begin
          env.read_reg(REG_RX_LANE_ID, value);
        end
      end
    endcase
  endtask

  // a frame with a candidate whose score is the pass threshold or next to it
  task score_at_threshold();
    wv_bdt_frame frame = env.stim.random_frame();
    int position = env.rng.below(WORDS);
    int c = position / JETS;
    int score;
    frame.data[position][c != 0 ? 50 : 30] = 1'b1;
    frame.seal();
    score = env.model.active.score(c, candidate_features(position, frame.payload(position),
                                                         frame.data[0][54:32], frame.data[1][54:32],
                                                         frame.data[2][57:32]));
    env.write_reg(c != 0 ? REG_EG_PASS_THR : REG_JET_PASS_THR,
                  (score + env.rng.range(-1, 1)) & 32'h3_FFFF);
    env.lane.push_frame(frame);
    env.wait_cycles(WORDS * 2);
  endtask

  virtual task body();
    bit [31:0] value;
    wv_bdt_apb_result_t result;
    env.set_scoring(env.rng.range(-3000, 3000), env.rng.range(-3000, 3000), env.rng.range(0, 10),
                    env.rng.range(0, 10));
    env.configure(env.random_forest());
    for (int round = 0; round < ROUNDS; round++) begin
      wv_bdt_forest fresh = env.random_forest();
      case (round % 3)
        0: env.start_traffic(0, 0, 4);
        1: env.start_traffic(0, 3, 4, 10);
        default: env.start_traffic(4, 30, 4, 2);
      endcase
      for (int i = 0; i < 120; i++) begin
        write_staging_word(fresh);
        if (env.rng.chance(40)) random_access(fresh);
      end
      env.commit(result);
      repeat (env.rng.range(1, 6)) env.read_reg(REG_STATUS, value);
      repeat (20) random_access(fresh);
      repeat (6) score_at_threshold();
    end
    env.drain();
    env.check_counters();
    check(env.model.stat("commits with a frame") > 0 && env.model.stat("commits at once") > 0,
          $sformatf("random: commits with a frame %0d, at once %0d, expected both",
                    env.model.stat("commits with a frame"), env.model.stat("commits at once")));
    check(env.model.stat("scores at the pass threshold") > 0, "random: no score at the pass threshold");
    check(env.model.stat("scored") >= 100, $sformatf(
          "random: %0d frames scored, expected at least 100", env.model.stat("scored")));
  endtask

endclass

initial begin
  static wv_bdt_test_random test = new();
  tests.push_back(test);
end
