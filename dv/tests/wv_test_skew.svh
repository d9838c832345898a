class wv_test_skew extends wv_test;

  function new();
    super.new("skew");
  endfunction

  task run_skews(wv_coef_set set, int skews[8]);
    string text = "";
    foreach (skews[k]) text = {text, $sformatf(" %0d", skews[k])};
    note($sformatf("lane skews%s", text));
    env.reset_dut(3);
    foreach (skews[k]) env.skew[k] = skews[k];
    env.configure(set);
    env.fill = env.FILL_RANDOM;
    env.start_traffic(16'(env.rng.below(65536)));
    env.wait_cycles(16 * 7);
    env.check_counters();
    env.drain();
  endtask

  virtual task body();
    wv_coef_set set = new();
    int skews[8];
    set.fill_physical(env.rng);

    // one lane late by 0 to 8 cycles, the others on time
    for (int lane = 0; lane < 8; lane++) begin
      for (int late = lane == 0 ? 0 : 1; late <= 8; late++) begin
        foreach (skews[k]) skews[k] = k == lane ? late : 0;
        run_skews(set, skews);
      end
    end

    // every lane takes every skew from 0 to 8 once, and each lane is once the latest
    for (int shift = 0; shift < 9; shift++) begin
      foreach (skews[k]) skews[k] = (k + shift) % 9;
      run_skews(set, skews);
    end

    // all lanes equally late, then random skews within the window
    foreach (skews[k]) skews[k] = 8;
    run_skews(set, skews);
    for (int i = 0; i < 2; i++) begin
      int low = env.rng.range(0, 4);
      foreach (skews[k]) skews[k] = low + env.rng.range(0, 8);
      skews[env.rng.below(8)] = low;
      skews[env.rng.below(8)] = low + 8;
      run_skews(set, skews);
    end
  endtask

endclass

initial begin
  static wv_test_skew test = new();
  tests.push_back(test);
end
