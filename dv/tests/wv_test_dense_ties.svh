// dense deposits from few values: many maxima per row, equal keys within a row and across rows
class wv_test_dense_ties extends wv_test;

  localparam int TICKS = 64;
  localparam int PATTERNS = 6;

  wv_coef_set set;

  function new();
    super.new("dense_ties");
  endfunction

  function wv_thresholds random_thresholds();
    wv_thresholds thr = new();
    thr.jet = env.rng.chance(30) ? 0 : env.rng.range(0, 3000);
    thr.eg = env.rng.chance(30) ? 0 : env.rng.range(0, 2000);
    thr.em_cut = env.rng.chance(30) ? 0 : env.rng.range(0, 200);
    thr.iso = env.rng.range(0, 40000);
    thr.ht = env.rng.chance(30) ? 0 : env.rng.range(0, 60000);
    return thr;
  endfunction

  function int pick(int values[$]);
    return values[env.rng.below(values.size())];
  endfunction

  // C as a share of S, so that the EM cut falls either way
  function void deposit(wv_towers towers, int row, int col, int value);
    int share = env.rng.range(0, 4);
    towers.set(row, col, value, value * share / 4);
  endfunction

  function wv_towers make_towers(int pattern);
    wv_towers towers = new();
    int values[$];
    int phase_row = env.rng.range(0, 2);
    int phase_col = env.rng.range(0, 2);
    int pitch = env.rng.range(2, 3);
    int high = env.rng.chance(50) ? 4095 : 32766;
    values.push_back(env.rng.range(1, high));
    if (env.rng.chance(60)) values.push_back(values[0]);
    if (env.rng.chance(60)) values.push_back(env.rng.range(1, high));
    towers.clear();
    case (pattern)
      // a lattice of equal peaks, up to 25 maxima in the core
      0: begin
        for (int r = 0; r < ROWS; r++) begin
          for (int col = 0; col < COLS; col++) begin
            if ((r + phase_row) % pitch == 0 && (col + phase_col) % pitch == 0)
              deposit(towers, r, col, pick(values));
          end
        end
      end
      // a field of tiny values, full of small plateaus
      1: towers.fill_random(env.rng, 0, env.rng.range(1, 3));
      // deposits of few values at random places, with a dense background of zero or one
      2: begin
        int count = env.rng.range(20, 90);
        towers.fill_random(env.rng, 0, env.rng.range(0, 1));
        for (int i = 0; i < count; i++)
        deposit(towers, env.rng.range(0, 15), env.rng.range(0, 15), pick(values));
      end
      // stripes along rows or columns, with a few breaks
      3: begin
        bit along_rows = env.rng.chance(50);
        int count = env.rng.range(0, 6);
        for (int r = 0; r < ROWS; r++) begin
          for (int col = 0; col < COLS; col++) begin
            int index = along_rows ? r : col;
            if (index % pitch == phase_row % pitch) deposit(towers, r, col, values[0]);
          end
        end
        for (int i = 0; i < count; i++)
        deposit(towers, env.rng.range(0, 15), env.rng.range(0, 15), pick(values));
      end
      // rectangles of equal towers that overlap or touch
      4: begin
        int count = env.rng.range(2, 8);
        for (int i = 0; i < count; i++) begin
          int top = env.rng.range(0, 13);
          int left = env.rng.range(0, 13);
          int height = env.rng.range(1, 4);
          int width = env.rng.range(1, 4);
          int value = pick(values);
          for (int r = top; r < top + height && r < ROWS; r++) begin
            for (int col = left; col < left + width && col < COLS; col++) begin
              deposit(towers, r, col, value);
            end
          end
        end
      end
      // a lattice that moves by one column from row to row
      default: begin
        for (int r = 0; r < ROWS; r++) begin
          for (int col = 0; col < COLS; col++) begin
            if ((col + r + phase_col) % pitch == 0 && (r + phase_row) % 2 == 0)
              deposit(towers, r, col, pick(values));
          end
        end
      end
    endcase
    return towers;
  endfunction

  function wv_tick_result model_of(wv_towers towers, wv_thresholds thr);
    wv_frame_info_t info = '{default: 0};
    info.configured = 1;
    return wv_tick_result::compute(towers, set, thr, info, 1);
  endfunction

  // equal keys among the first nine entries, within one row and across rows
  static function void count_ties(wv_candidate_t list[$], ref int same_row, ref int other_row);
    for (int i = 0; i < list.size() && i < LIST_LENGTH + 1; i++) begin
      for (int k = i + 1; k < list.size() && k < LIST_LENGTH + 1; k++) begin
        if (list[i].value != list[k].value) continue;
        if (list[i].row == list[k].row) same_row++;
        else other_row++;
      end
    end
  endfunction

  // a value from the lower half of a sorted list, so that most candidates stay
  function int unsigned low_value(wv_candidate_t list[$], int fallback);
    if (list.size() == 0) return fallback;
    return list[list.size()/2+env.rng.below((list.size()+1)/2)].value;
  endfunction

  // thresholds equal to the value of some candidate of the batch, so that the compares meet
  // equality
  function wv_thresholds matching_thresholds(wv_towers batch[$]);
    wv_thresholds all = new();
    wv_thresholds thr = random_thresholds();
    wv_tick_result result;
    wv_towers towers = batch[env.rng.below(batch.size())];
    int cuts[$];
    all.jet = 0;
    all.eg = 0;
    all.em_cut = 0;
    all.iso = 0;
    all.ht = 0;
    result = model_of(towers, all);

    // an EM cut that some cluster meets exactly, 256 F3 = t G
    foreach (result.clusters[k]) begin
      longint scaled = 256 * longint'(result.clusters[k].f3);
      int unsigned value = result.clusters[k].value;
      if (value > 0 && scaled % value == 0 && scaled / value <= 255) cuts.push_back(scaled / value);
    end
    if (cuts.size() > 0 && env.rng.chance(70)) thr.em_cut = cuts[env.rng.below(cuts.size())];
    all.em_cut = thr.em_cut;
    result = model_of(towers, all);
    if (env.rng.chance(80)) thr.jet = low_value(result.jets, thr.jet);
    if (env.rng.chance(90)) thr.eg = low_value(result.clusters, thr.eg);
    if (env.rng.chance(80)) thr.ht = low_value(result.jets, thr.ht);
    if (env.rng.chance(80) && result.clusters.size() > 0) begin
      wv_candidate_t cluster = result.clusters[env.rng.below(result.clusters.size())];
      thr.iso = result.j[cluster.row][cluster.col] - cluster.value;
    end
    return thr;
  endfunction

  virtual task body();
    wv_thresholds thr;
    int full_lists = 0;
    int jets_25 = 0;
    int row_five = 0;
    int jet_same_row = 0;
    int jet_other_row = 0;
    int cluster_same_row = 0;
    int cluster_other_row = 0;
    int equal_jet = 0;
    int equal_ht = 0;
    int equal_eg = 0;
    int equal_iso = 0;
    int equal_em = 0;

    // E = 2S and F = min(2C, E) near the top of the E field
    set = new();
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) set.set_tower(r, col, 16383, 0, 0, 16383, 0, 0);
    end
    env.configure(set);
    env.fill = env.FILL_ZERO;
    env.start_traffic(16'(env.rng.below(65536)));

    // the thresholds of a batch are written before its ticks are queued, so they apply to all
    for (int batch = 0; batch < TICKS / 8; batch++) begin
      wv_stim   stims [$];
      wv_towers towers[$];
      for (int i = 0; i < 8; i++) towers.push_back(make_towers(env.rng.below(PATTERNS)));
      thr = matching_thresholds(towers);
      env.write_thresholds(thr);
      foreach (towers[i]) begin
        wv_stim stim = new(towers[i]);
        wv_tick_result result = model_of(stim.towers, thr);
        int per_row[ROWS];
        foreach (per_row[r]) per_row[r] = 0;
        foreach (result.jets[k]) begin
          per_row[result.jets[k].row]++;
          if (result.jets[k].value == thr.jet) equal_jet++;
          if (result.jets[k].value == thr.ht) equal_ht++;
        end
        foreach (result.clusters[k]) begin
          wv_candidate_t cluster = result.clusters[k];
          if (cluster.value == thr.eg) equal_eg++;
          if (result.j[cluster.row][cluster.col] - cluster.value == thr.iso) equal_iso++;
          if (256 * longint'(cluster.f3) == longint'(thr.em_cut) * cluster.value) equal_em++;
        end
        foreach (per_row[r]) if (per_row[r] == 5) row_five++;
        if (result.jets.size() > LIST_LENGTH && result.clusters.size() > LIST_LENGTH) full_lists++;
        if (result.jets.size() == 25) jets_25++;
        count_ties(result.jets, jet_same_row, jet_other_row);
        count_ties(result.clusters, cluster_same_row, cluster_other_row);
        stims.push_back(stim);
        env.queue(stim);
      end
      env.wait_sent(stims[7]);
      env.wait_until(stims[7].slot.t_cycle + 12);
    end
    note($sformatf(
         "dense_ties: %0d ticks with both lists full, %0d with 25 jets, %0d rows with five jets",
         full_lists,
         jets_25,
         row_five
         ));
    note($sformatf(
         "dense_ties: jet ties %0d in a row, %0d across rows; e/g ties %0d, %0d",
         jet_same_row,
         jet_other_row,
         cluster_same_row,
         cluster_other_row
         ));
    note($sformatf(
         "dense_ties: at a threshold, jet %0d, H_T %0d, e/g %0d, isolation %0d, EM cut %0d",
         equal_jet,
         equal_ht,
         equal_eg,
         equal_iso,
         equal_em
         ));
    check(full_lists > 0 && row_five > 0, "scenario: no full lists or no row with five jets");
    check(jet_same_row > 0 && jet_other_row > 0 && cluster_same_row > 0 && cluster_other_row > 0,
          "scenario: equal keys missing within a row or across rows");
    check(equal_jet > 0 && equal_ht > 0 && equal_eg > 0 && equal_iso > 0 && equal_em > 0,
          "scenario: a compare never met equality");
    env.wait_cycles(16 * 4);
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_dense_ties test = new();
  tests.push_back(test);
end
