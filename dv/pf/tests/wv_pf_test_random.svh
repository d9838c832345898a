class wv_pf_test_random extends wv_pf_test;

  localparam int ROUNDS = 8;
  localparam int TICKS = 300;

  function new();
    super.new("random");
    max_cycles = 400000;
  endfunction

  task random_access();
    bit [31:0] value;
    case (env.rng.below(
        8
    ))
      0, 1: env.read_reg(REG_STATUS, value);
      2: env.read_reg(counter_address(env.rng.below(COUNTERS)), value);
      3: begin
        int setting = env.rng.below(SETTINGS);
        env.write_setting(setting, env.random_setting(setting));
      end
      4: env.read_reg(setting_address(env.rng.below(SETTINGS)), value);
      5: env.write_reg(REG_OUT_LANE_ID, env.rng.bits(32));
      6: env.write_reg(REG_CTRL, env.rng.chance(70) ? CTRL_PUPPI_EN : 0);
      default: env.wait_cycles(env.rng.range(1, 40));
    endcase
  endtask

  virtual task body();
    env.stim.realistic_percent = 50;
    for (int round = 0; round < ROUNDS; round++) begin
      int offset = env.rng.range(-17, -1);
      longint round_end;
      env.random_settings();
      case (round % 4)
        0: env.start_traffic(0, 0, -17, -1);
        1: env.start_traffic(0, 0, offset, offset);
        2: env.start_traffic(0, 6, -17, -1);
        default: begin
          env.start_traffic(0, 2, -17, -1);
          env.traffic.calo_fault_percent = 2;
          env.traffic.track_fault_percent = 2;
          env.traffic.missing_percent = 2;
          env.traffic.wrong_tick_percent = 2;
        end
      endcase
      env.stim.valid_percent = env.rng.range(50, 100);
      env.stim.track_valid_percent = env.rng.range(60, 100);
      env.stim.vertex_percent = env.rng.range(70, 100);
      round_end = env.now() + TICKS * WORDS;
      while (env.now() < round_end) random_access();
      env.traffic = new();
    end
    env.drain();
    env.check_counters();
    check(env.model.stat("passes") >= ROUNDS * TICKS * 3 / 4, $sformatf(
          "random: %0d passes, expected at least %0d",
          env.model.stat(
              "passes"
          ),
          ROUNDS * TICKS * 3 / 4
          ));
    for (int offset = -17; offset <= -1; offset++) begin
      check(env.model.stat($sformatf("used at offset %0d", offset)) > 0, $sformatf(
            "random: no track frame used at offset %0d", offset));
    end
    check(env.model.stat("fakes") > 0 && env.model.stat("electrons") > 0 && env.model.stat("photons"
          ) > 0 && env.model.stat("neutral hadrons") > 0 && env.model.stat("weights between 0 and 1"
          ) > 0 && env.model.stat("no vertex") > 0,
          "random: a candidate kind or a weight between 0 and 1 never occurred");
    check(env.model.stat("link ties") > 0 && env.model.stat("z0 at DZ_MAX") > 0 && env.model.stat(
          "alpha below 8") > 0, "random: no link tie, z0 at DZ_MAX or alpha below 8");
  endtask

endclass

initial begin
  static wv_pf_test_random test = new();
  tests.push_back(test);
end
