class wv_test_thresholds extends wv_test;

  function new();
    super.new("thresholds");
  endfunction

  function wv_towers make_towers();
    wv_towers towers = new();
    towers.clear();
    towers.set(5, 5, 5000, 5000);
    towers.set(10, 10, 3000, 1000);
    towers.set(10, 12, 900, 0);
    towers.set(12, 4, 2500, 2500);
    towers.set(7, 8, 300, 300);
    return towers;
  endfunction

  // F = E / 2 in every tower, so EM_CUT = 128 meets the cut exactly
  function wv_towers edge_towers();
    wv_towers towers = new();
    towers.clear();
    towers.set(4, 4, 4000, 2000);
    towers.set(7, 8, 600, 300);
    towers.set(10, 9, 2400, 1200);
    return towers;
  endfunction

  function wv_tick_result model_of(wv_thresholds thr, wv_towers towers = null);
    wv_coef_set set = new();
    wv_frame_info_t info = '{default: 0};
    set.identity();
    info.configured = 1;
    if (towers == null) towers = make_towers();
    return wv_tick_result::compute(towers, set, thr, info, 1);
  endfunction

  function string register_name(int which);
    case (which)
      0: return "JET_THR";
      1: return "EG_THR";
      2: return "EM_CUT";
      3: return "ISO_THR";
      default: return "HT_THR";
    endcase
  endfunction

  function wv_thresholds with_value(wv_thresholds base, int which, int unsigned value);
    wv_thresholds thr = base.copy();
    case (which)
      0: thr.jet = value;
      1: thr.eg = value;
      2: thr.em_cut = value;
      3: thr.iso = value;
      default: thr.ht = value;
    endcase
    return thr;
  endfunction

  virtual task body();
    int unsigned low[5] = '{1, 1, 50, 100, 0};
    int unsigned high[5] = '{4600, 4000, 150, 5000, 4500};
    bit at_high[5] = '{0, 0, 0, 0, 0};
    wv_thresholds base = new();
    wv_coef_set set = new();
    wv_apb_result_t result;

    base.jet = low[0];
    base.eg = low[1];
    base.em_cut = low[2];
    base.iso = low[3];
    base.ht = low[4];

    // each register alone must change the frame
    for (int which = 0; which < 5; which++) begin
      wv_tick_result a = model_of(base);
      wv_tick_result b = model_of(with_value(base, which, high[which]));
      bit differ = 0;
      for (int w = 0; w < 16; w++) if (a.frame.data[w] != b.frame.data[w]) differ = 1;
      check(differ, $sformatf("pattern: %s does not change the frame", register_name(which)));
    end

    set.identity();
    env.configure(set);
    env.write_thresholds(base);
    env.template = make_towers();
    env.fill = env.FILL_TEMPLATE;
    env.start_traffic(16'h0300);
    env.wait_cycles(16 * 5);

    // writes completing from t_T - 5 to t_T + 24, one register at a time
    for (int offset = -5; offset <= 24; offset++) begin
      int which = (offset + 5) % 5;
      wv_stim stim = new();
      longint target;
      env.queue(stim);
      env.wait_sent(stim);
      target = stim.slot.t_cycle + offset;
      env.wait_until(target - 1);
      at_high[which] = !at_high[which];
      env.apb.write(env.address(register_name(which)), at_high[which] ? high[which] : low[which],
                    result);
      check(
          result.done == target, $sformatf(
          "%s write completed in cycle %0d, planned %0d", register_name(which), result.done, target
          ));
      env.wait_cycles(16 * 2);
    end

    // two registers of one tick written on both sides of the sample cycle
    for (int offset = 5; offset <= 8; offset++) begin
      wv_stim stim = new();
      longint target;
      env.queue(stim);
      env.wait_sent(stim);
      target = stim.slot.t_cycle + offset;
      env.wait_until(target - 1);
      at_high[0] = !at_high[0];
      at_high[1] = !at_high[1];
      env.apb.write(env.address(register_name(0)), at_high[0] ? high[0] : low[0], result);
      env.apb.write(env.address(register_name(1)), at_high[1] ? high[1] : low[1], result);
      env.wait_cycles(16 * 2);
    end

    // each threshold exactly at a window's value, then one step past it
    begin
      wv_tick_result boundary;
      int unsigned exact[5];
      int unsigned past[5];
      int row;
      int col;
      env.write_thresholds(base);
      boundary = model_of(base, edge_towers());
      check(boundary.jets.size() > 0 && boundary.clusters.size() > 0,
            "pattern: no jet or cluster at the edges");
      row = boundary.clusters[0].row;
      col = boundary.clusters[0].col;
      foreach (boundary.clusters[i]) begin
        int r = boundary.clusters[i].row;
        int c = boundary.clusters[i].col;
        if (boundary.j[r][c] > boundary.g[r][c]) begin
          row = r;
          col = c;
        end
      end
      exact = '{
          boundary.jets[0].value,
          boundary.clusters[0].value,
          128,
          boundary.j[row][col] - boundary.g[row][col],
          boundary.jets[0].value
      };
      past = '{exact[0] + 1, exact[1] + 1, 129, exact[3] - 1, exact[4] + 1};
      check(exact[3] > 0, "pattern: no cluster has energy in its ring");
      env.template = edge_towers();
      env.wait_cycles(16 * 3);
      for (int which = 0; which < 5; which++) begin
        env.write_reg(register_name(which), exact[which]);
        env.wait_cycles(16 * 2);
        env.write_reg(register_name(which), past[which]);
        env.wait_cycles(16 * 2);
        env.write_reg(register_name(which), low[which]);
      end
      env.wait_cycles(16 * 2);
    end
  endtask

endclass

initial begin
  static wv_test_thresholds test = new();
  tests.push_back(test);
end
