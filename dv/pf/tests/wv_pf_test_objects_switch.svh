class wv_pf_test_objects_switch extends wv_pf_test;

  localparam int TICKS = 240;

  function new();
    super.new("objects_switch");
  endfunction

  // objects of one half of the map, jets and clusters apart, so every object leaves a residual
  function wv_pf_pair switch_pair(bit half);
    wv_pf_pair pair = new();
    int jet_rows = half ? 10 : 0;
    int cluster_rows = half ? 0 : 10;
    pair.tick = env.stim.tick++;
    pair.calo = new();
    for (int k = 0; k < JETS; k++) begin
      int unsigned energy = half ? env.rng.range(8000, 16000) : env.rng.range(2000, 7999);
      pair.calo.data[k][59:0] = env.stim.jet_payload(
          energy,
          jet_rows + env.rng.range(
              0, 5
          ),
          half ? env.rng.range(
              8, 15
          ) : env.rng.range(
              0, 7
          ),
          1
      );
    end
    for (int k = 0; k < CLUSTERS; k++) begin
      int unsigned energy = half ? env.rng.range(5000, 9999) : env.rng.range(2000, 4999);
      pair.calo.data[JETS+k][59:0] = env.stim.cluster_payload(
          energy,
          cluster_rows + env.rng.range(
              0, 5
          ),
          half ? env.rng.range(
              0, 7
          ) : env.rng.range(
              8, 15
          ),
          1
      );
    end
    pair.calo.set_tick(pair.tick);
    pair.calo.set_lane_id(env.stim.calo_lane_id);
    pair.calo.set_flags(12'(env.rng.bits(12)) & ~12'h020);
    pair.calo.seal();

    // track j one quarter-tower from object j
    pair.track = new();
    for (int j = 0; j < TRACKS; j++) begin
      wv_pf_object_t object = decode_object(j, pair.calo.data[j][59:0], 0);
      wv_pf_track_t  track;
      track.valid = 1;
      track.pt = half ? env.rng.range(1, 60) : env.rng.range(61, 120);
      track.eta = object.eta + (half ? 1 : -1);
      track.phi = object.phi;
      track.z0 = half ? env.rng.range(-512, -1) : env.rng.range(0, 511);
      track.quality = half ? 7 : 1 + env.rng.below(6);
      track.charge = half;
      pair.track.data[j][59:0] = encode_track(track);
      pair.track.sideband[j] = 4'(env.rng.bits(4));
    end
    pair.track.data[0][53] = 1'b0;
    pair.track.set_tick(pair.tick);
    pair.track.set_lane_id(env.stim.track_lane_id);
    pair.track.seal();
    return pair;
  endfunction

  function int neutrals(wv_pf_pass pass);
    int count = 0;
    for (int i = 0; i < OBJECTS; i++) count += pass.neutral[i] != 0;
    return count;
  endfunction

  virtual task body();
    int full = 0;
    int first = env.model.passes;
    // a weight above zero for every object with a track in reach
    env.write_setting(ALPHA_ZERO_NEUTRAL, 0);
    env.write_setting(ALPHA_ZERO_PHOTON, 0);
    env.write_setting(SLOPE_NEUTRAL, 255);
    env.write_setting(SLOPE_PHOTON, 255);
    for (int tick = 0; tick < TICKS; tick++) begin
      if (tick == TICKS / 2) begin
        env.drain();
        env.write_reg(REG_CTRL, 0);
      end
      env.keep_up();
      void'(env.send_tick(switch_pair(tick % 2)));
    end
    env.drain();
    for (int i = 0; i < env.model.finished.size(); i++) begin
      if (env.model.finished[i].id >= first && neutrals(env.model.finished[i]) == OBJECTS) full++;
    end
    check(full >= TICKS - 4, $sformatf(
          "objects_switch: %0d of %0d frames with every neutral", full, TICKS));
    env.check_counters();
  endtask

endclass

initial begin
  static wv_pf_test_objects_switch test = new();
  tests.push_back(test);
end
