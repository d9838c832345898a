class wv_pf_test_double_count extends wv_pf_test;

  function new();
    super.new("double_count");
  endfunction

  // a jet and an e/g cluster at one tower, one PV track one quarter-tower away, every other
  // object and track invalid
  function wv_pf_pair deposit(int unsigned j_energy, int unsigned g_energy, int unsigned pt);
    wv_pf_pair pair = new();
    int row = env.rng.range(1, 14);
    int column = env.rng.range(1, 14);
    int jet = env.rng.below(JETS);
    int cluster = env.rng.below(CLUSTERS);
    int slot = env.rng.below(TRACKS);
    wv_pf_track_t track;
    pair.tick = env.stim.tick++;
    pair.calo = new();
    for (int k = 0; k < JETS; k++) begin
      pair.calo.data[k][59:0] =
          env.stim.jet_payload(env.rng.bits(21), env.rng.below(16), env.rng.below(16), 0);
      pair.calo.data[JETS+k][59:0] =
          env.stim.cluster_payload(env.rng.bits(20), env.rng.below(16), env.rng.below(16), 0);
    end
    pair.calo.data[jet][59:0] = env.stim.jet_payload(j_energy, row, column, 1);
    pair.calo.data[JETS+cluster][59:0] = env.stim.cluster_payload(g_energy, row, column, 1);
    pair.calo.set_tick(pair.tick);
    pair.calo.set_lane_id(env.stim.calo_lane_id);
    pair.calo.seal();
    pair.track = new();
    for (int k = 0; k < TRACKS; k++)
    pair.track.data[k][59:0] = 60'(env.rng.next64()) & ~(60'h1 << 42);
    track.valid = 1;
    track.pt = pt;
    track.eta = 4 * column + 2 + (env.rng.chance(50) ? 1 : -1);
    track.phi = 4 * row + 2;
    track.z0 = 5;
    track.quality = 3;
    track.charge = env.rng.chance(50);
    pair.track.data[slot][59:0] = encode_track(track);
    pair.track.data[0][52:43] = 10'd3;
    pair.track.data[0][53] = 1'b1;
    pair.track.set_tick(pair.tick);
    pair.track.set_lane_id(env.stim.track_lane_id);
    pair.track.seal();
    return pair;
  endfunction

  function longint output_sum(wv_pf_pass pass);
    longint sum = 0;
    for (int j = 0; j < TRACKS; j++) sum += pass.charged[j][13:0];
    for (int i = 0; i < OBJECTS; i++) sum += pass.neutral[i][13:0];
    return sum;
  endfunction

  function int kinds(wv_pf_pass pass, bit [2:0] kind);
    int count = 0;
    for (int j = 0; j < TRACKS; j++) count += pass.charged[j] != 0 && pass.charged_type(j) == kind;
    for (int i = 0; i < OBJECTS; i++) count += pass.neutral[i] != 0 && pass.neutral_type(i) == kind;
    return count;
  endfunction

  // the pass of the last tick sent, once its output frame has been checked
  task send(wv_pf_pair pair, output wv_pf_pass pass);
    void'(env.send_tick(pair));
    env.drain();
    pass = env.model.finished[$];
    check(pass.tick() == pair.tick, "double_count: the last pass is not the tick sent");
  endtask

  task deposit_case(string what, int unsigned j_energy, int unsigned g_energy, int unsigned pt,
                    bit [2:0] charged_kind);
    wv_pf_pass pass;
    send(deposit(j_energy, g_energy, pt), pass);
    check(output_sum(pass) == j_energy, $sformatf(
          "double_count: %s (J %0d, G %0d, pT %0d), output pT %0d, deposit %0d",
          what,
          j_energy,
          g_energy,
          pt,
          output_sum(
              pass
          ),
          j_energy
          ));
    check(kinds(pass, charged_kind) == 1, $sformatf(
          "double_count: %s, no charged candidate of type %0d", what, charged_kind));
  endtask

  virtual task body();
    int shifts[$] = {0, 1, 2, 3, 5, 31};

    // a pion beside a jet with a small cluster, and an electron inside a jet, at full weight
    deposit_case("pion", 220, 20, 200, TYPE_CHARGED_HADRON);
    deposit_case("electron", 220, 200, 200, TYPE_ELECTRON);

    // the same at random, with the weight at one
    env.write_reg(REG_CTRL, 0);
    repeat (8) begin
      int unsigned g = env.rng.range(10, 3000);
      int unsigned pt = g + (g >> 2) + env.rng.range(1, 2000);
      deposit_case("pion", pt + env.rng.range(1, 4000), g, pt, TYPE_CHARGED_HADRON);
    end
    repeat (8) begin
      int unsigned g = env.rng.range(10, 3000);
      int unsigned pt = env.rng.range(1, g + (g >> 2));
      deposit_case("electron", (pt > g ? pt : g) + env.rng.range(1, 4000), g, pt, TYPE_ELECTRON);
    end

    // the electron tolerance at its limit and one above
    foreach (shifts[i]) begin
      env.write_setting(ELE_TOL_SHIFT, shifts[i]);
      repeat (3) begin
        int unsigned g = env.rng.range(4, 5000);
        int unsigned limit = g + (g >> shifts[i]);
        int unsigned j_energy = limit + env.rng.range(1, 3000);
        deposit_case("electron at the edge", j_energy, g, limit, TYPE_ELECTRON);
        deposit_case("charged hadron above the edge", j_energy, g, limit + 1, TYPE_CHARGED_HADRON);
      end
    end
    env.check_counters();
  endtask

endclass

initial begin
  static wv_pf_test_double_count test = new();
  tests.push_back(test);
end
