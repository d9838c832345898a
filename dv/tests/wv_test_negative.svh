class wv_test_negative extends wv_test;

  function new();
    super.new("negative");
  endfunction

  // S around its pedestal, C mostly below its pedestal
  function wv_towers noise_towers(wv_coef_set set);
    wv_towers towers = new();
    for (int r = 0; r < 16; r++) begin
      for (int col = 0; col < 16; col++) begin
        int ped_s = set.ped_s[r][col];
        int ped_c = set.ped_c[r][col];
        int s_raw = ped_s + env.rng.range(-60, 400);
        int c_raw = ped_c + env.rng.range(-300, 40);
        if (s_raw < 0) s_raw = 0;
        if (c_raw < 0) c_raw = 0;
        towers.set(r, col, s_raw, c_raw);
      end
    end
    return towers;
  endfunction

  virtual task body();
    wv_coef_set  set = new();
    int unsigned e;
    int unsigned f;

    // C below its pedestal: aS = 1.6, aC = 0.6, pedestals 100, S = 1100, C = 90 give 1606
    wv_tick_result::solve_tower(1100, 90, 13107, 4915, 4915, 13107, 100, 100, e, f);
    check(e == 1606, $sformatf("model: E = %0d for the pedestal case, expected 1606", e));

    for (int r = 0; r < 16; r++) begin
      for (int col = 0; col < 16; col++) begin
        set.set_tower(r, col, env.rng.range(9000, 16383), env.rng.range(3000, 16383), env.rng.range(
                      2000, 9000), env.rng.range(9000, 16383), env.rng.range(200, 1023),
                      env.rng.range(300, 1023));
      end
    end
    set.set_tower(7, 7, 13107, 4915, 4915, 13107, 100, 100);
    env.configure(set);
    env.write_reg("JET_THR", 1);
    env.write_reg("EG_THR", 1);
    env.write_reg("EM_CUT", 0);
    env.write_reg("ISO_THR", 500);
    env.fill = env.FILL_SPARSE;
    env.start_traffic(16'h0000);
    for (int i = 0; i < 40; i++) begin
      wv_stim stim = new(noise_towers(set));
      if (i % 4 == 0) stim.towers.set(7, 7, 1100, 90);
      env.queue(stim);
    end
    env.wait_cycles(16 * 44);
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_negative test = new();
  tests.push_back(test);
end
