class wv_test_top8 extends wv_test;

  function new();
    super.new("top8");
  endfunction

  function wv_tick_result model_of(wv_towers towers, wv_thresholds thr);
    wv_coef_set set = new();
    wv_frame_info_t info = '{default: 0};
    set.identity();
    info.configured = 1;
    return wv_tick_result::compute(towers, set, thr, info, 1);
  endfunction

  // deposits on a jittered grid of pitch 3 from few values, and some on the border rows and columns
  function wv_towers grid_towers(int values[$]);
    wv_towers towers = new();
    towers.fill_random(env.rng, 0, 3);
    for (int i = 0; i < 4; i++) begin
      for (int k = 0; k < 4; k++) begin
        int row = 4 + 3 * i + env.rng.range(0, 1);
        int col = 4 + 3 * k + env.rng.range(0, 1);
        int value = values[env.rng.below(values.size())];
        if (env.rng.chance(85)) towers.set(row, col, value, value + env.rng.range(0, 50));
      end
    end
    for (int n = 0; n < 6; n++) begin
      int value = values[env.rng.below(values.size())];
      int border = env.rng.range(0, 2);
      if (env.rng.chance(50)) border = 15 - border;
      if (env.rng.chance(50)) towers.set(border, env.rng.range(0, 15), value, value);
      else towers.set(env.rng.range(0, 15), border, value, value);
    end
    return towers;
  endfunction

  virtual task body();
    wv_coef_set set = new();
    wv_thresholds thr = new();
    int values[$];
    int many_jets = 0;
    int many_clusters = 0;
    int jet_ties = 0;
    int cluster_ties = 0;
    int ht_over_eight = 0;

    set.identity();
    env.configure(set);
    thr.jet = 1;
    thr.eg = 1;
    thr.em_cut = 0;
    thr.iso = 2000;
    thr.ht = 1500;
    env.write_thresholds(thr);
    env.fill = env.FILL_ZERO;
    env.start_traffic(16'hABC0);

    for (int i = 0; i < 48; i++) begin
      wv_stim stim;
      wv_tick_result result;
      int ht_jets = 0;
      values.delete();
      case (i % 3)
        0: values = '{1000, 1000, 2000};
        1: values = '{1500, 2500, 2500, 4000};
        default: values = '{env.rng.range(1, 30000)};
      endcase
      stim   = new(grid_towers(values));
      result = model_of(stim.towers, thr);
      foreach (result.jets[k]) if (result.jets[k].value >= thr.ht) ht_jets++;
      if (result.jets.size() > 8) many_jets++;
      if (result.clusters.size() > 8) many_clusters++;
      if (result.jets.size() > 8 && result.jets[7].value == result.jets[8].value) jet_ties++;
      if (result.clusters.size() > 8 && result.clusters[7].value == result.clusters[8].value)
        cluster_ties++;
      if (ht_jets > 8) ht_over_eight++;
      env.queue(stim);
    end
    check(many_jets > 0 && many_clusters > 0, $sformatf(
          "scenario: %0d ticks with more than eight jets, %0d with more than eight clusters",
          many_jets,
          many_clusters
          ));
    check(jet_ties > 0 && cluster_ties > 0, $sformatf(
          "scenario: %0d jet ties and %0d cluster ties across the eighth place",
          jet_ties,
          cluster_ties
          ));
    check(ht_over_eight > 0, "scenario: no tick with more than eight jets in H_T");
    env.wait_cycles(16 * 52);
  endtask

endclass

initial begin
  static wv_test_top8 test = new();
  tests.push_back(test);
end
