class wv_pf_test_limits extends wv_pf_test;

  function new();
    super.new("limits");
  endfunction

  // a good calo frame whose only valid objects are jet 0 and e/g cluster 0, too far apart for
  // the jet's window
  function wv_pf_frame lone_objects(bit [15:0] tick, int unsigned energy);
    wv_pf_frame frame = new();
    frame.set_tick(tick);
    frame.set_lane_id(env.stim.calo_lane_id);
    for (int k = 1; k < JETS; k++) begin
      frame.data[k][59:0] =
          env.stim.jet_payload(env.rng.bits(21), env.rng.below(16), env.rng.below(16), 0);
      frame.data[JETS+k][59:0] =
          env.stim.cluster_payload(env.rng.bits(20), env.rng.below(16), env.rng.below(16), 0);
    end
    frame.data[0][59:0] = env.stim.jet_payload(energy, 2, 2, 1);
    frame.data[JETS][59:0] = env.stim.cluster_payload(energy, 12, 12, 1);
    frame.seal();
    return frame;
  endfunction

  function wv_pf_pass last_pass();
    return env.model.finished[env.model.finished.size()-1];
  endfunction

  // neutral hadron and photon of residual R with PUPPI off, so that their pT is R itself
  task neutral_top(int unsigned energy);
    wv_pf_pair pair = env.stim.next_pair();
    wv_pf_pass pass;
    pair.calo = lone_objects(pair.tick, energy);
    void'(env.send_tick(pair, 0, -9, null, null, 0));
    env.settle();
    pass = last_pass();
    check(pass.tick() == pair.tick && pass.weighted[0] == energy && pass.weighted[JETS] == energy,
          $sformatf("limits: neutral residual of %0d not reached", energy));
    check(pass.neutral_type(0) == TYPE_NEUTRAL_HADRON && pass.neutral_type(JETS) == TYPE_PHOTON,
          $sformatf("limits: no neutral hadron and photon at %0d", energy));
  endtask

  // the only track frame of the tick has a CRC error and ends d cycles before the pass start
  task bad_track_end(int d);
    wv_pf_pair pair = env.stim.next_pair();
    int flagged = env.model.stat("track input error flagged");
    bit in_range = d >= 2 && d <= 18;
    void'(env.send_tick(pair, 0, 1 - d, null, env.stim.make_fault(FAULT_CRC, TRACK)));
    env.settle();
    check(last_pass().tick() == pair.tick && last_pass().missing, $sformatf(
          "limits: pass with a bad frame in p - %0d found a frame", d));
    check(env.model.stat("track input error flagged") == flagged + int'(in_range), $sformatf(
          "limits: bad frame in p - %0d %s", d, in_range ? "not flagged" : "flagged"));
  endtask

  virtual task body();
    int clears = env.model.stat("clears");
    int ends[4] = '{19, 18, 2, 1};
    env.stim.upstream_percent = 0;

    // a clear that also turns PUPPI off
    env.write_reg(REG_CTRL, CTRL_COUNT_CLEAR);
    env.check_counters();

    // neutral pT on either side of the top of its field
    for (int unsigned energy = 16382; energy <= 16384; energy++) neutral_top(energy);

    // a bad track frame at each edge of the range that flags it and one cycle outside
    foreach (ends[i]) bad_track_end(ends[i]);

    env.write_reg(REG_CTRL, CTRL_COUNT_CLEAR | CTRL_PUPPI_EN);
    env.check_counters();
    check(env.model.stat("clears") == clears + 2, "limits: counters not cleared twice");
  endtask

endclass

initial begin
  static wv_pf_test_limits test = new();
  tests.push_back(test);
end
