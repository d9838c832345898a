class wv_test_saturation extends wv_test;

  function new();
    super.new("saturation");
  endfunction

  virtual task body();
    wv_coef_set set = new();
    wv_towers towers;
    wv_stim stim;
    wv_apb_result_t result;

    // E = S in columns 0 to 7, E = 2S + 2C' clamped at 65535 in columns 8 to 15
    set.identity();
    for (int r = 0; r < 16; r++) begin
      for (int col = 8; col < 16; col++) set.set_tower(r, col, 16383, 16383, 0, 8192, 0, 1023);
    end
    env.configure(set);
    env.write_reg("JET_THR", 1);
    env.write_reg("EG_THR", 1);
    env.write_reg("EM_CUT", 0);
    env.write_reg("HT_THR", 1);
    env.fill = env.FILL_ZERO;
    env.start_traffic(16'h1000);

    // saturated S, saturated C with S small, clamped E, at the centre and at the edge of windows
    for (int i = 0; i < 24; i++) begin
      towers = new();
      towers.fill_random(env.rng, 0, 60);
      for (int n = 0; n < 6; n++) begin
        int row = env.rng.range(1, 14);
        int col = env.rng.range(1, 14);
        case (env.rng.below(
            4
        ))
          0: towers.set(row, col, 32767, env.rng.range(0, 32767));
          1: towers.set(row, col, env.rng.range(0, 200), 32767);
          2: towers.set(row, col, 32767, 32767);
          default: towers.set(row, col, env.rng.range(20000, 32766), 0);
        endcase
        if (env.rng.chance(50))
          towers.set(row + env.rng.range(-1, 1), col + env.rng.range(-2, 2), 9000, 9000);
      end
      stim = new(towers);
      env.queue(stim);
    end

    // every tower saturated, then one saturated lane failing its CRC
    towers = new();
    towers.fill_random(env.rng, 32767, 32767);
    stim = new(towers);
    env.queue(stim);
    towers = new();
    towers.fill_random(env.rng, 0, 100);
    for (int r = 0; r < 16; r++) towers.set(r, 6, 32767, 32767);
    stim = new(towers);
    env.queue(stim);
    stim = new(towers);
    stim.fault[3] = wv_lane_fault::bit_error(7, 12);
    env.queue(stim);
    env.wait_sent(stim);
    env.wait_cycles(16 * 3);
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_saturation test = new();
  tests.push_back(test);
end
