class wv_test_random extends wv_test;

  function new();
    super.new("random");
  endfunction

  function wv_thresholds random_thresholds();
    wv_thresholds thr = new();
    thr.jet = env.rng.chance(70) ? env.rng.range(0, 20000) : env.rng.range(0, 2097151);
    thr.eg = env.rng.chance(70) ? env.rng.range(0, 10000) : env.rng.range(0, 1048575);
    thr.em_cut = env.rng.range(0, 255);
    thr.iso = env.rng.chance(70) ? env.rng.range(0, 20000) : env.rng.range(0, 2097151);
    thr.ht = env.rng.chance(70) ? env.rng.range(0, 40000) : env.rng.range(0, 2097151);
    return thr;
  endfunction

  function wv_coef_set random_set();
    wv_coef_set set = new();
    if (env.rng.chance(50)) set.fill_physical(env.rng);
    else set.fill_random(env.rng);
    return set;
  endfunction

  virtual task body();
    wv_coef_set set;
    wv_apb_result_t result;
    int phases = 4;

    // static skews within the deskew window
    begin
      int low = env.rng.range(0, 3);
      foreach (env.skew[k]) env.skew[k] = low + env.rng.range(0, 8);
      env.skew[env.rng.below(8)] = low;
    end

    env.configure(random_set());
    env.write_thresholds(random_thresholds());
    env.fill = env.FILL_SPARSE;
    env.start_traffic(16'(env.rng.below(65536)));

    for (int phase = 0; phase < phases; phase++) begin
      env.fill = env.rng.chance(30) ? env.FILL_RANDOM : env.FILL_SPARSE;

      // thresholds at random moments, one register at a time
      for (int i = 0; i < 6; i++) begin
        wv_thresholds thr = random_thresholds();
        env.wait_cycles(env.rng.range(0, 40));
        case (env.rng.below(
            5
        ))
          0: env.write_reg("JET_THR", thr.jet);
          1: env.write_reg("EG_THR", thr.eg);
          2: env.write_reg("EM_CUT", thr.em_cut);
          3: env.write_reg("ISO_THR", thr.iso);
          default: env.write_reg("HT_THR", thr.ht);
        endcase
      end

      // a new set under traffic, with idle cycles between some transfers
      env.apb.idle_before = env.rng.chance(50) ? env.rng.range(1, 3) : 0;
      set = random_set();
      env.write_coefficients(set);
      env.apb.idle_before = 0;
      env.wait_cycles(env.rng.range(0, 15));
      env.commit(result);
      env.wait_cycles(16 * env.rng.range(2, 6));
    end
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_random test = new();
  tests.push_back(test);
end
