// towers, coefficients, pedestals and thresholds at the ends of their fields
class wv_test_extremes extends wv_test;

  localparam int SETS = 6;
  localparam int TICKS_PER_SET = 6;

  int coefficients[$] = '{0, 1, 2, 4096, 8191, 8192, 16382, 16383};
  int pedestals[$] = '{0, 1, 511, 512, 1022, 1023};
  int raws[$] = '{0, 1, 1022, 1023, 1024, 16383, 16384, 32765, 32766, 32767};

  function new();
    super.new("extremes");
  endfunction

  function int pick(int values[$]);
    return values[env.rng.below(values.size())];
  endfunction

  // mostly end values, some draws from the whole field
  function int draw(int values[$], int high);
    return env.rng.chance(80) ? pick(values) : env.rng.range(0, high);
  endfunction

  function wv_coef_set make_set(int kind);
    wv_coef_set set = new();
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) begin
        case (kind)
          // largest gains, E clamps through a negative c
          0: set.set_tower(r, col, 16383, 16383, 16383, 16383, 0, 1023);
          // E = 2S and F = min(2C, E)
          1: set.set_tower(r, col, 16383, 0, 0, 16383, 0, 0);
          default:
          set.set_tower(r, col, draw(coefficients, 16383), draw(coefficients, 16383), draw(
                        coefficients, 16383), draw(coefficients, 16383), draw(pedestals, 1023),
                        draw(pedestals, 1023));
        endcase
      end
    end
    return set;
  endfunction

  function wv_towers make_towers(int style);
    wv_towers towers = new();
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) begin
        case (style)
          0: towers.set(r, col, 32767, 32767);
          1: towers.set(r, col, 32766, 0);
          2: towers.set(r, col, draw(raws, 32767), draw(raws, 32767));
          default: begin
            if (env.rng.chance(50)) towers.set(r, col, 32766, 0);
            else towers.set(r, col, draw(raws, 32767), draw(raws, 32767));
          end
        endcase
      end
    end
    return towers;
  endfunction

  function wv_thresholds make_thresholds();
    wv_thresholds thr = new();
    int field21[$] = '{0, 1, 65535, 589815, 1638375, 1638376, 2097151};
    int field20[$] = '{0, 1, 65535, 589815, 589816, 1048575};
    thr.jet = draw(field21, 2097151);
    thr.eg = draw(field20, 1048575);
    thr.em_cut = draw('{0, 1, 128, 254, 255}, 255);
    thr.iso = draw(field21, 2097151);
    thr.ht = draw(field21, 2097151);
    return thr;
  endfunction

  virtual task body();
    wv_apb_result_t result;
    wv_stim stims[$];
    int clamped = 0;
    int full_windows = 0;

    env.configure(make_set(0));
    env.write_thresholds(make_thresholds());
    env.fill = env.FILL_ZERO;
    env.start_traffic(16'hFFF0);

    for (int set_index = 0; set_index < SETS; set_index++) begin
      wv_coef_set set = make_set(set_index < 2 ? set_index : 2);
      for (int i = 0; i < TICKS_PER_SET; i++) begin
        // every tower clamped, then every tower saturated, once start-up is over
        int style = set_index == 0 && (i == 3 || i == 4) ? 4 - i : env.rng.below(4);
        wv_stim stim = new(make_towers(style));
        stims.push_back(stim);
        env.queue(stim);
      end
      env.write_coefficients(set);
      env.commit(result);
      env.write_thresholds(make_thresholds());
      env.wait_sent(stims[stims.size()-1]);
      env.wait_cycles(env.rng.range(0, 15));
      env.write_thresholds(make_thresholds());
    end
    env.wait_received(stims[stims.size()-1].slot);

    // what the checked frames held
    foreach (stims[i]) begin
      wv_tick_result tick = stims[i].slot.expected;
      if (!stims[i].slot.received || tick == null) continue;
      foreach (tick.e[r, col]) if (tick.e[r][col] == E_MAX) clamped++;
      foreach (tick.j[r, col]) if (tick.j[r][col] == 25 * E_MAX) full_windows++;
    end
    note($sformatf(
         "extremes: %0d towers at the E clamp, %0d jet windows at 25 * 65535", clamped, full_windows
         ));
    check(clamped > 0 && full_windows > 0, "scenario: no clamped tower or no full jet window");
    env.wait_cycles(16 * 4);
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_extremes test = new();
  tests.push_back(test);
end
