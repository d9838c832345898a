class wv_pf_test_full_scale extends wv_pf_test;

  function new();
    super.new("full_scale");
  endfunction

  function wv_pf_frame calo_frame(bit [15:0] tick);
    wv_pf_frame frame = new();
    frame.set_tick(tick);
    frame.set_lane_id(env.stim.calo_lane_id);
    for (int k = 0; k < JETS; k++) begin
      frame.data[k][59:0] = env.stim.jet_payload(0, env.rng.below(16), env.rng.below(16), 0);
      frame.data[JETS+k][59:0] =
          env.stim.cluster_payload(0, env.rng.below(16), env.rng.below(16), 0);
    end
    return frame;
  endfunction

  function wv_pf_frame track_frame(bit [15:0] tick);
    wv_pf_frame frame = new();
    frame.set_tick(tick);
    frame.set_lane_id(env.stim.track_lane_id);
    return frame;
  endfunction

  function void seal(wv_pf_pair pair);
    pair.calo.seal();
    pair.track.seal();
  endfunction

  function wv_pf_pair empty_pair();
    wv_pf_pair pair = new();
    pair.tick  = env.stim.tick++;
    pair.calo  = calo_frame(pair.tick);
    pair.track = track_frame(pair.tick);
    return pair;
  endfunction

  // a jet near full scale with e/g clusters near full scale in its window, and tracks of up to
  // full scale linked to the jet or to a cluster
  function wv_pf_pair saturated_jet(int clusters, bit tracks_on_jet);
    wv_pf_pair pair = empty_pair();
    int row = env.rng.range(2, 13);
    int column = env.rng.range(2, 13);
    pair.calo.data[0][59:0] = env.stim.jet_payload(21'h1F_FFFF - env.rng.below(4), row, column, 1);
    for (int k = 0; k < clusters; k++) begin
      pair.calo.data[JETS+k][59:0] = env.stim.cluster_payload(
          20'hF_FFFF - env.rng.below(
              4
          ),
          row + env.rng.range(
              -2, 2
          ),
          column + env.rng.range(
              -2, 2
          ),
          1
      );
    end
    for (int j = 0; j < TRACKS; j++) begin
      wv_pf_track_t track;
      int target = tracks_on_jet ? 0 : JETS + env.rng.below(clusters);
      wv_pf_object_t object = decode_object(target, pair.calo.data[target][59:0], 0);
      track.valid = 1;
      track.pt = env.rng.chance(50) ? 16'hFFFF : env.rng.range(60000, 65535);
      track.eta = object.eta;
      track.phi = object.phi + (j % 2 ? 1 : -1);
      track.z0 = 0;
      track.quality = 7;
      track.charge = j % 2;
      pair.track.data[j][59:0] = encode_track(track);
    end
    seal(pair);
    return pair;
  endfunction

  // 16 PV tracks of pT 1023 or more at delta R^2 = 1 from one object, with every other object
  // out of reach
  function wv_pf_pair full_alpha(bit cluster);
    wv_pf_pair pair = empty_pair();
    int target = cluster ? JETS + env.rng.below(CLUSTERS) : env.rng.below(JETS);
    int row = env.rng.range(1, 14);
    int column = env.rng.range(1, 14);
    wv_pf_object_t object;
    if (cluster)
      pair.calo.data[target][59:0] = env.stim.cluster_payload(20'hF_FFFF, row, column, 1);
    else pair.calo.data[target][59:0] = env.stim.jet_payload(21'h1F_FFFF, row, column, 1);
    object = decode_object(target, pair.calo.data[target][59:0], 0);
    for (int j = 0; j < TRACKS; j++) begin
      wv_pf_track_t track;
      int side = j % 4;
      track.valid = 1;
      track.pt = env.rng.chance(50) ? 1023 : env.rng.range(1024, 65535);
      track.eta = object.eta + (side == 0 ? 1 : side == 1 ? -1 : 0);
      track.phi = object.phi + (side == 2 ? 1 : side == 3 ? -1 : 0);
      track.z0 = env.rng.range(-2, 2);
      track.quality = 7;
      track.charge = env.rng.chance(50);
      pair.track.data[j][59:0] = encode_track(track);
    end
    pair.track.data[0][53] = 1'b1;
    seal(pair);
    return pair;
  endfunction

  virtual task body();
    longint unsigned alpha_max = 64'd16 * 1023 * 1023 * 255;
    longint unsigned alpha_seen = 0;
    int negative = 0;
    int first = env.model.passes;
    env.write_setting(TRACK_PT_MAX, 32'hFFFF);
    for (int round = 0; round < 4; round++) begin
      for (int clusters = 1; clusters <= CLUSTERS; clusters++) begin
        env.keep_up();
        void'(env.send_tick(saturated_jet(clusters, 1)));
        env.keep_up();
        void'(env.send_tick(saturated_jet(clusters, 0)));
      end
      repeat (8) begin
        env.keep_up();
        void'(env.send_tick(full_alpha(env.rng.chance(50))));
      end
      env.drain();
      // every code of alpha reaches 239 at full scale, so try weights on either side of it
      env.write_setting(ALPHA_ZERO_NEUTRAL, round < 2 ? 238 : 0);
      env.write_setting(ALPHA_ZERO_PHOTON, round < 2 ? 239 : 0);
      env.write_setting(SLOPE_NEUTRAL, 255);
      env.write_setting(SLOPE_PHOTON, round == 3 ? 1 : 255);
      env.write_setting(R_HAD2, round % 2 ? 64 : 8191);
    end
    env.drain();
    foreach (env.model.finished[i]) begin
      wv_pf_pass pass = env.model.finished[i];
      if (pass.id < first) continue;
      for (int k = 0; k < OBJECTS; k++) begin
        if (pass.alpha[k] > alpha_seen) alpha_seen = pass.alpha[k];
        if (pass.objects[k].valid && pass.residual[k] < -64'sd2097152) negative++;
      end
    end
    check(alpha_seen == alpha_max, $sformatf(
          "full_scale: largest alpha %0d, full scale %0d", alpha_seen, alpha_max));
    check(negative > 0, "full_scale: no residual below -2^21");
    env.check_counters();
  endtask

endclass

initial begin
  static wv_pf_test_full_scale test = new();
  tests.push_back(test);
end
