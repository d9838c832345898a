class wv_test_plateau extends wv_test;

  function new();
    super.new("plateau");
  endfunction

  function wv_tick_result model_of(wv_towers towers);
    wv_coef_set set = new();
    wv_thresholds thr = new();
    wv_frame_info_t info = '{default: 0};
    set.identity();
    thr.jet = 1;
    thr.eg = 1;
    thr.em_cut = 0;
    info.configured = 1;
    return wv_tick_result::compute(towers, set, thr, info, 1);
  endfunction

  function int count_at(wv_candidate_t list[$], int row, int col);
    int count = 0;
    foreach (list[i]) if (list[i].row == row && list[i].col == col) count++;
    return count;
  endfunction

  // two maxima of one value joined by windows of that value
  function bit joined(wv_tick_result result, bit use_g, wv_candidate_t a, wv_candidate_t b);
    bit seen[16] [16];
    int rows[ $];
    int cols[ $];
    foreach (seen[r, c]) seen[r][c] = 0;
    rows.push_back(a.row);
    cols.push_back(a.col);
    seen[a.row][a.col] = 1;
    while (rows.size() > 0) begin
      int r = rows.pop_front();
      int c = cols.pop_front();
      if (r == b.row && c == b.col) return 1;
      for (int dr = -1; dr <= 1; dr++) begin
        for (int dc = -1; dc <= 1; dc++) begin
          int nr = r + dr;
          int nc = c + dc;
          if (nr < 2 || nr > 13 || nc < 2 || nc > 13 || seen[nr][nc]) continue;
          if ((use_g ? result.g[nr][nc] : result.j[nr][nc]) != a.value) continue;
          seen[nr][nc] = 1;
          rows.push_back(nr);
          cols.push_back(nc);
        end
      end
    end
    return 0;
  endfunction

  function int plateau_pairs(wv_tick_result result, bit use_g);
    wv_candidate_t list[$];
    int pairs = 0;
    list = use_g ? result.clusters : result.jets;
    foreach (list[i]) begin
      for (int k = i + 1; k < list.size(); k++) begin
        if (list[i].value == list[k].value && joined(result, use_g, list[i], list[k])) pairs++;
      end
    end
    return pairs;
  endfunction

  function void add(ref wv_stim stims[$], input wv_towers towers);
    wv_stim stim = new(towers);
    stims.push_back(stim);
  endfunction

  virtual task body();
    wv_coef_set set = new();
    wv_towers towers;
    wv_tick_result result;
    wv_stim stims[$];

    set.identity();
    env.configure(set);
    env.write_reg("JET_THR", 1);
    env.write_reg("EG_THR", 1);
    env.write_reg("EM_CUT", 0);
    env.fill = env.FILL_ZERO;
    env.start_traffic(16'h4000);

    // rectangular: a lone tower and a block of equal towers, each a maximum at the plateau's top-left
    for (int i = 0; i < 6; i++) begin
      int height = env.rng.range(1, 3);
      int width = env.rng.range(1, 3);
      int row = env.rng.range(5, 14 - height);
      int col = env.rng.range(5, 14 - width);
      int value = env.rng.range(500, 9000);
      towers = new();
      towers.clear();
      for (int r = row; r < row + height; r++) begin
        for (int c = col; c < col + width; c++)
        if (r < 16 && c < 16) towers.set(r, c, value, value);
      end
      result = model_of(towers);
      check(result.jets.size() == 1 && count_at(result.jets, row + height - 3, col + width - 3
            ) == 1, $sformatf(
            "model: block at (%0d, %0d) size %0d x %0d gives %0d jets, not one at (%0d, %0d)",
            row,
            col,
            height,
            width,
            result.jets.size(),
            row + height - 3,
            col + width - 3
            ));
      check(result.clusters.size() == 1 && count_at(
            result.clusters, row + height - 2, col + width - 2) == 1, $sformatf(
            "model: block at (%0d, %0d) gives %0d clusters, not one at (%0d, %0d)",
            row,
            col,
            result.clusters.size(),
            row + height - 2,
            col + width - 2
            ));
      add(stims, towers);
    end

    // irregular: U-shaped plateaus of G and of J, each with two maxima
    towers = new();
    towers.clear();
    towers.set(7, 7, 1000, 1000);
    towers.set(5, 5, 1000, 1000);
    towers.set(5, 9, 1000, 1000);
    towers.set(8, 7, 1000, 1000);
    result = model_of(towers);
    check(plateau_pairs(result, 1) >= 1 && count_at(result.clusters, 6, 6) == 1 && count_at(
          result.clusters, 6, 8) == 1,
          "model: the G plateau does not give maxima (6, 6) and (6, 8)");
    add(stims, towers);

    towers = new();
    towers.clear();
    towers.set(7, 7, 1000, 1000);
    towers.set(4, 4, 1000, 1000);
    towers.set(4, 10, 1000, 1000);
    towers.set(9, 7, 1000, 1000);
    result = model_of(towers);
    check(plateau_pairs(result, 0) >= 1 && count_at(result.jets, 5, 5) == 1 && count_at(
          result.jets, 5, 8) == 1, "model: the J plateau does not give maxima (5, 5) and (5, 8)");
    add(stims, towers);

    // the same shapes moved and scaled, and random small-valued fields full of ties
    for (int i = 0; i < 6; i++) begin
      int dr = env.rng.range(-2, 3);
      int dc = env.rng.range(-2, 2);
      int value = env.rng.range(1, 20000);
      towers = new();
      towers.clear();
      towers.set(7 + dr, 7 + dc, value, value);
      towers.set(5 + dr, 5 + dc, value, value);
      towers.set(5 + dr, 9 + dc, value, value);
      towers.set(8 + dr, 7 + dc, value, value);
      add(stims, towers);
    end
    for (int i = 0; i < 12; i++) begin
      towers = new();
      towers.clear();
      for (int n = 0; n < 10; n++) begin
        int value = env.rng.range(1, 2);
        towers.set(env.rng.range(0, 15), env.rng.range(0, 15), value, value);
      end
      add(stims, towers);
    end

    foreach (stims[i]) begin
      wv_stim quiet = new();
      env.queue(stims[i]);
      env.queue(quiet);
    end
    env.wait_sent(stims[stims.size()-1]);
  endtask

endclass

initial begin
  static wv_test_plateau test = new();
  tests.push_back(test);
end
