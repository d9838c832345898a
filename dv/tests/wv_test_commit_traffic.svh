class wv_test_commit_traffic extends wv_test;

  function new();
    super.new("commit_traffic");
  endfunction

  // identity, except rows 14, 15, 0 and 1 in set B: E = (S - 50) / 2
  function wv_coef_set make_set(bit second);
    wv_coef_set set = new();
    set.identity();
    if (second) begin
      int rows[4] = '{14, 15, 0, 1};
      foreach (rows[i]) begin
        for (int col = 0; col < 16; col++) set.set_tower(rows[i], col, 4096, 0, 0, 8192, 50, 0);
      end
    end
    return set;
  endfunction

  // a jet at (12, 3) only while row 15 is below row 10, and at (3, 8) only while row 0 is below row 5
  function wv_towers make_towers();
    wv_towers towers = new();
    towers.clear();
    towers.set(14, 5, 3000, 3000);
    towers.set(10, 5, 2000, 2000);
    towers.set(15, 5, 2200, 2200);
    towers.set(1, 10, 3000, 3000);
    towers.set(5, 10, 2000, 2000);
    towers.set(0, 10, 2200, 2200);
    towers.set(7, 14, 1500, 1500);
    towers.set(8, 1, 1700, 1700);
    return towers;
  endfunction

  function bit has_jet(wv_tick_result result, int row, int col);
    foreach (result.jets[i]) if (result.jets[i].row == row && result.jets[i].col == col) return 1;
    return 0;
  endfunction

  virtual task body();
    wv_coef_set sets[2];
    wv_tick_result results[2];
    wv_frame_info_t info;
    wv_thresholds thr = new();
    wv_apb_result_t result;
    int rows[$] = '{14, 15, 0, 1};
    int current = 0;

    // the pattern must tell the two sets apart in rows 15 and 0
    sets[0] = make_set(0);
    sets[1] = make_set(1);
    info = '{default: 0};
    info.configured = 1;
    thr.jet = 1;
    foreach (results[i]) results[i] = wv_tick_result::compute(make_towers(), sets[i], thr, info, 1);
    check(!has_jet(results[0], 12, 3) && has_jet(results[1], 12, 3),
          "pattern: row 15 does not decide the jet at (12, 3)");
    check(!has_jet(results[0], 3, 8) && has_jet(results[1], 3, 8),
          "pattern: row 0 does not decide the jet at (3, 8)");

    env.write_reg("JET_THR", thr.jet);
    env.configure(sets[0]);
    env.template = make_towers();
    env.fill = env.FILL_TEMPLATE;
    env.start_traffic(16'h0200);
    env.wait_cycles(16 * 6);

    // one commit for every cycle of the tick, each swapping the two sets
    for (int phase = -13; phase <= 6; phase++) begin
      wv_stim stim = new();
      longint target;
      current = 1 - current;
      env.write_coefficient_rows(sets[current], rows);
      env.queue(stim);
      env.wait_sent(stim);
      target = stim.slot.t_cycle + phase;
      env.wait_until(target - 1);
      env.commit(result);
      check(result.done == target, $sformatf(
            "commit completed in cycle %0d, planned %0d", result.done, target));
      env.wait_cycles(16 * 3);
    end
  endtask

endclass

initial begin
  static wv_test_commit_traffic test = new();
  tests.push_back(test);
end
