class wv_pf_test_settings_cutoff extends wv_pf_test;

  // CTRL.PUPPI_EN and OUT_LANE_ID follow the fifteen pass settings
  localparam int PUPPI = SETTINGS;
  localparam int OUT_LANE = SETTINGS + 1;

  int late_writes;

  function new();
    super.new("settings_cutoff");
    max_cycles = 300000;
  endfunction

  // two values far apart, so that most frames come out differently
  function bit [31:0] contrast(int setting, bit high);
    case (setting)
      PUPPI: return high;
      OUT_LANE: return high ? 4'hB : 4'(env.rng.range(0, 10));
      DZ_MAX: return high ? 1023 : 0;
      QUALITY_MIN: return high ? 7 : 0;
      R_EM2: return high ? 300 : 0;
      R_HAD2: return high ? 3000 : 0;
      R0_2: return high ? 8191 : 0;
      RMIN2: return high ? 8191 : 0;
      TRACK_PT_MAX: return high ? 65535 : 0;
      ELE_TOL_SHIFT: return high ? 31 : 0;
      ALPHA_ZERO_PHOTON, ALPHA_ZERO_NEUTRAL: return high ? 200 : 0;
      SLOPE_PHOTON, SLOPE_NEUTRAL: return high ? 255 : 3;
      default: return high ? 32'h1F_FFFF : 0;
    endcase
  endfunction

  function bit [15:0] address(int setting);
    if (setting == PUPPI) return REG_CTRL;
    if (setting == OUT_LANE) return REG_OUT_LANE_ID;
    return setting_address(setting);
  endfunction

  task write_at(bit [15:0] addr, bit [31:0] data, longint access);
    wv_pf_apb_result_t result;
    env.wait_until(access - 1);
    env.write(addr, data, result);
    check(result.done == access, $sformatf(
          "settings_cutoff: write of %04h completed in cycle %0d, planned for %0d",
          addr,
          result.done,
          access
          ));
  endtask

  virtual task body();
    bit high = 0;
    env.stim.realistic_percent = 100;
    env.start_traffic(0, 0, -9, -9);
    env.wait_cycles(100);

    // every setting in every cycle from c + W - 3 to c + W + 3 of a tick
    for (int setting = 0; setting <= OUT_LANE; setting++) begin
      for (int delta = -3; delta <= 3; delta++) begin
        longint s = env.next_calo_start(env.now() + 8);
        high = !high;
        write_at(address(setting), contrast(setting, high), s + WORDS - 1 + env.track_wait + delta);
      end
      env.write_reg(address(setting),
                    setting == PUPPI ? 1 : setting == OUT_LANE ? 32'hB : setting_reset(setting));
    end

    // lane IDs around s + 4 of a frame on the lane
    for (int lane = 0; lane < LANES; lane++) begin
      bit [15:0] addr = lane == CALO ? REG_CALO_LANE_ID : REG_TRACK_LANE_ID;
      bit [ 3:0] right = lane == CALO ? env.stim.calo_lane_id : env.stim.track_lane_id;
      for (int delta = -3; delta <= 3; delta++) begin
        longint s = env.next_calo_start(env.now() + 30);
        longint restore;
        if (lane == TRACK) s = env.track_start(s, -9);
        write_at(addr, 32'(right ^ 4'h5), s + 4 + delta);
        restore = s + 5 + env.rng.range(0, 8);
        while (env.now() < restore) env.wait_cycles(1);
        env.write_reg(addr, 32'(right));
        env.wait_cycles(WORDS * 2);
      end
    end
    env.drain();
    env.check_counters();
    check(env.model.stat("calo lane-ID error") >= 4 && env.model.stat("track lane-ID error") >= 4,
          $sformatf(
          "settings_cutoff: %0d calo and %0d track lane-ID errors",
          env.model.stat(
              "calo lane-ID error"
          ),
          env.model.stat(
              "track lane-ID error"
          )
          ));
  endtask

endclass

initial begin
  static wv_pf_test_settings_cutoff test = new();
  tests.push_back(test);
end
