class wv_test_crc_seed extends wv_test;

  function new();
    super.new("crc_seed");
  endfunction

  // one cluster seed on every lane, in rows 3 to 12
  function wv_towers make_towers(int shift);
    wv_towers towers = new();
    towers.fill_random(env.rng, 0, 40);
    for (int k = 0; k < 8; k++) begin
      int row = 3 + (k * 3 + shift) % 10;
      int col = 2 * k + (k + shift) % 2;
      towers.set(row, col, 6000 + 500 * k, 5000 + 300 * k);
      towers.set(row, col + ((col % 2) ? -1 : 1), 900, 900);
    end
    return towers;
  endfunction

  virtual task body();
    wv_coef_set set = new();
    int positions[4] = '{0, 3, 1, 2};

    set.identity();
    env.configure(set);
    env.write_reg("JET_THR", 1);
    env.write_reg("EG_THR", 1);
    env.write_reg("EM_CUT", 0);
    env.fill = env.FILL_SPARSE;
    env.start_traffic(16'hFFFA);
    env.wait_cycles(16 * 5);

    // a bit error on each lane: payload, input flags, CRC nibble, payload of the seed row
    for (int k = 0; k < 8; k++) begin
      foreach (positions[p]) begin
        wv_stim stim = new(make_towers(k + p));
        wv_stim after = new(make_towers(k + p));
        case (positions[p])
          0: stim.fault[k] = wv_lane_fault::bit_error(env.rng.range(0, 15), env.rng.range(0, 59));
          1:
          stim.fault[k] = wv_lane_fault::bit_error(env.rng.range(5, 7), 64 + env.rng.range(0, 3));
          2:
          stim.fault[k] = wv_lane_fault::bit_error(env.rng.range(8, 15), 64 + env.rng.range(0, 3));
          default:
          stim.fault[k] = wv_lane_fault::bit_error(3 + (k * 3 + k + p) % 10, env.rng.range(0, 29));
        endcase
        env.queue(stim);
        env.queue(after);
        if (p == 0 && k == 3) begin
          wv_stim twice = new(make_towers(1));
          twice.fault[k]   = wv_lane_fault::bit_error(4, 5);
          twice.fault[k+1] = wv_lane_fault::bit_error(9, 40);
          env.queue(twice);
        end
        env.wait_sent(after);
      end
    end
    env.wait_cycles(16 * 4);
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_crc_seed test = new();
  tests.push_back(test);
end
