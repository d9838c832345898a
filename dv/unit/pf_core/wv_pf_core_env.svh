// passes, schedule, reference and checks of the pass core bench
class wv_pf_core_env;

  localparam int INITIAL_RESET_CYCLES = 4;
  localparam int TAIL_CYCLES = 40;
  localparam int REPORT_LIMIT = 40;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  wv_pf_random random;
  int unsigned errors;
  int unsigned checks;
  int unsigned reported;
  int unsigned seen[string];

  wv_pf_pass passes[$];
  string vector_dir;

  // schedule, one entry a cycle
  longint end_cycle;
  bit reset_low[];
  int track_owner[];
  int object_owner[];
  int hold_owner[];
  int fake_owner[];
  int charged_owner[];
  int handoff_owner[];

  // accuracy of alpha against the double-precision model, the relative error where the
  // 1 % bound applies and the absolute error where the 1/16 floor does
  int unsigned alpha_compared;
  real worst_relative;
  real worst_absolute;
  real worst_share;
  string worst_where;
  int unsigned linked_compared;

  // pT and distance pairs met by a sum of 16 equal terms
  bit sweep_met[int];

  function new(int unsigned seed);
    random = new(64'(seed) * 64'h0000_0001_0000_0001 + 64'h5046_434F_5245);
    errors = 0;
    checks = 0;
    reported = 0;
    alpha_compared = 0;
    linked_compared = 0;
    worst_relative = 0.0;
    worst_absolute = 0.0;
    worst_share = 0.0;
    worst_where = "no alpha compared";
  endfunction

  function void fail(string text);
    errors++;
    if (reported < REPORT_LIMIT) begin
      reported++;
      $error("%s", text);
    end
  endfunction

  function void check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  function void note(string what, int unsigned count = 1);
    if (seen.exists(what)) seen[what] += count;
    else seen[what] = count;
  endfunction

  function int unsigned seen_count(string what);
    return seen.exists(what) ? seen[what] : 0;
  endfunction

  // a scenario that the test is named for must have happened
  function void expect_seen(string what, int unsigned wanted = 1);
    int unsigned count = seen_count(what);
    checks++;
    if (count < wanted)
      fail($sformatf("scenario not reached: %s %0d times, wanted at least %0d", what, count, wanted
           ));
  endfunction

  // reference of one pass, with the scenarios it shows when count is set
  function void evaluate(wv_pf_pass pass, bit count);
    pass_cfg_t cfg = pass.cfg;
    int quality_min = int'(cfg.quality_min);
    int dz_max = int'(cfg.dz_max);
    int r_em2 = int'(cfg.r_em2);
    int r_had2 = int'(cfg.r_had2);
    int r0_2 = int'(cfg.r0_2);
    int rmin2 = int'(cfg.rmin2);
    int pt_max = int'(cfg.track_pt_max);
    int shift = int'(cfg.ele_tol_shift);
    bit any_primary = 1'b0;
    bit any_used = 1'b0;
    int valid_objects = 0;
    foreach (pass.objects[i]) begin
      pass.linked[i] = 0;
      pass.alpha_sum[i] = 0;
      pass.alpha[i] = 0;
      pass.alpha_double[i] = 0.0;
      pass.alpha_terms[i] = 0;
      pass.alpha_term_pt[i] = 0;
      pass.alpha_term_distance[i] = 0;
      pass.alpha_equal[i] = 1'b1;
      if (pass.objects[i].valid) valid_objects++;
    end

    for (int j = 0; j < NUM_TRACKS; j++) begin
      track_t track = pass.tracks[j];
      int pt = int'(track.pt);
      int distance[NUM_OBJECTS];
      int link = -1;
      int dz = 0;
      bit used = track.valid && int'(track.quality) >= quality_min;
      bit primary = 1'b0;
      bit fake;
      candidate_t candidate = '0;

      if (used) begin
        dz = magnitude(signed_z(track.z0) - signed_z(pass.vertex.z));
        primary = !pass.vertex.valid || dz <= dz_max;
      end
      foreach (distance[i]) distance[i] = delta_r2(track, pass.objects[i]);

      // link, e/gamma clusters first, ties to the lower index
      if (used) begin
        for (int k = EG_FIRST; k < NUM_OBJECTS; k++) begin
          if (pass.objects[k].valid && distance[k] <= r_em2 &&
              (link < 0 || distance[k] < distance[link]))
            link = k;
        end
        if (link < 0) begin
          for (int k = 0; k < NUM_JETS; k++) begin
            if (pass.objects[k].valid && distance[k] <= r_had2 &&
                (link < 0 || distance[k] < distance[link]))
              link = k;
          end
        end
      end
      fake = used && link < 0 && pt > pt_max;
      if (link >= 0) pass.linked[link] += pt;

      if (used && !fake) begin
        candidate.pt = CAND_PT_W'(pt > CAND_PT_MAX ? CAND_PT_MAX : pt);
        candidate.eta = track.eta;
        candidate.phi = track.phi;
        candidate.charge = track.charge;
        if (!primary) candidate.kind = TYPE_CHARGED_PILE_UP;
        else if (link >= int'(EG_FIRST) && longint'(pt) <= electron_limit(
                pass.objects[link].energy, shift
            ))
          candidate.kind = TYPE_ELECTRON;
        else candidate.kind = TYPE_CHARGED_HADRON;
      end

      // alpha of every valid object
      if (primary && !fake) begin
        for (int i = 0; i < NUM_OBJECTS; i++) begin
          int d = distance[i];
          if (pass.objects[i].valid && d >= 1 && d >= rmin2 && d <= r0_2) begin
            if (pass.alpha_terms[i] == 0) begin
              pass.alpha_term_pt[i] = pt;
              pass.alpha_term_distance[i] = d;
            end else if (pt != pass.alpha_term_pt[i] || d != pass.alpha_term_distance[i]) begin
              pass.alpha_equal[i] = 1'b0;
            end
            pass.alpha_sum[i] += alpha_term(pt, d);
            pass.alpha_double[i] += alpha_exact(pt, d);
            pass.alpha_terms[i]++;
          end
        end
      end

      pass.used[j] = used;
      pass.primary[j] = primary;
      pass.fake[j] = fake;
      pass.link[j] = link;
      pass.charged[j] = candidate;

      if (count) begin
        if (used) any_used = 1'b1;
        if (primary) any_primary = 1'b1;
        note_track(pass, j, distance, dz);
      end
    end

    foreach (pass.objects[i]) begin
      if (pass.alpha_sum[i] >= ALPHA_SUM_LIMIT)
        fail($sformatf(
             "%s: reference PUPPI sum %0d of object %0d overflows 34 bits",
             pass.label,
             pass.alpha_sum[i],
             i
             ));
      pass.alpha[i] = alpha_of_sum(pass.alpha_sum[i]);
    end

    if (count) note_pass(pass, valid_objects, any_used, any_primary);
  endfunction

  // scenarios of one track
  function void note_track(wv_pf_pass pass, int j, int distance[NUM_OBJECTS], int dz);
    pass_cfg_t cfg = pass.cfg;
    track_t track = pass.tracks[j];
    int pt = int'(track.pt);
    int link = pass.link[j];
    int r_em2 = int'(cfg.r_em2);
    int r_had2 = int'(cfg.r_had2);
    int r0_2 = int'(cfg.r0_2);
    int rmin2 = int'(cfg.rmin2);
    int pt_max = int'(cfg.track_pt_max);
    int shift = int'(cfg.ele_tol_shift);
    bit in_alpha = 1'b0;

    if (track.valid && int'(track.quality) == int'(cfg.quality_min)) note("quality_equal");
    if (track.valid && int'(track.quality) + 1 == int'(cfg.quality_min)) note("quality_below");
    if (track.valid && track.quality == 0 && cfg.quality_min == 0) note("quality_zero");
    if (!track.valid && track.quality == QUALITY_MAX) note("invalid_track_quality");
    if (!pass.used[j]) return;

    note("used");
    if (pass.fake[j]) note("fake");
    else if (!pass.primary[j]) note("pile_up");
    else if (pass.charged[j].kind == TYPE_ELECTRON) note("electron");
    else note("hadron");
    if (!pass.vertex.valid) note("no_vertex_used");
    else begin
      if (dz == int'(cfg.dz_max)) note("dz_equal");
      if (dz == int'(cfg.dz_max) + 1) note("dz_above");
      if (dz == DZ_FIELD_MAX) note(pass.primary[j] ? "dz_extreme_primary" : "dz_extreme_pile_up");
    end

    // links, edges and ties
    if (link >= int'(EG_FIRST)) note("em_link");
    else if (link >= 0) note("jet_link");
    else note("unlinked");
    for (int k = 0; k < NUM_OBJECTS; k++) begin
      bit em = k >= int'(EG_FIRST);
      if (!pass.objects[k].valid) begin
        if (distance[k] <= (em ? r_em2 : r_had2)) note($sformatf("invalid_near_%0d", k));
        continue;
      end
      if (em && distance[k] == r_em2 && link == k) note("em_edge_in");
      if (em && distance[k] == r_em2 + 1 && link < int'(EG_FIRST)) note("em_edge_out");
      if (!em && distance[k] == r_had2 && link == k) note("jet_edge_in");
      if (!em && distance[k] == r_had2 + 1 && link != k && link < int'(EG_FIRST))
        note("jet_edge_out");
      if (link >= 0 && k > link && distance[k] == distance[link] && em == (link >= int'(EG_FIRST)))
        note(em ? "em_tie" : "jet_tie");
      if (!em && link >= int'(EG_FIRST) && distance[k] < distance[link] && distance[k] <= r_had2)
        note("em_over_nearer_jet");
      if (distance[k] == 0) note("distance_zero");
    end

    // fakes and the track pT limit
    if (link < 0 && pt == pt_max) note("pt_max_equal_unlinked");
    if (link < 0 && pt == pt_max + 1) note("pt_max_above_unlinked");
    if (link >= 0 && pt == pt_max + 1) note("pt_max_above_linked");
    if (link < 0 && pt_max == 0 && pt == 0) note("pt_max_zero_kept");

    // electron tolerance
    if (pass.primary[j] && link >= int'(EG_FIRST)) begin
      longint limit = electron_limit(pass.objects[link].energy, shift);
      if (longint'(pt) == limit) note($sformatf("electron_equal_%0d", shift));
      if (longint'(pt) == limit + 1) note($sformatf("electron_above_%0d", shift));
    end
    if (!pass.primary[j] && link >= int'(EG_FIRST) && longint'(pt) <= electron_limit(
            pass.objects[link].energy, shift
        ))
      note("pile_up_on_electron");

    // alpha window
    if (pass.primary[j] && !pass.fake[j]) begin
      for (int i = 0; i < NUM_OBJECTS; i++) begin
        int d = distance[i];
        if (!pass.objects[i].valid) continue;
        if (d == 0 && rmin2 == 0 && r0_2 >= 0) note("alpha_distance_zero");
        if (d >= 1 && d == rmin2 && d <= r0_2) note("alpha_rmin_in");
        if (d >= 1 && d == rmin2 - 1 && d <= r0_2) note("alpha_rmin_out");
        if (d >= 1 && d == r0_2 && d >= rmin2) note("alpha_r0_in");
        if (d == r0_2 + 1 && d >= rmin2) note("alpha_r0_out");
        if (d >= 1 && d >= rmin2 && d <= r0_2) in_alpha = 1'b1;
      end
    end
    if (pass.fake[j]) begin
      for (int i = 0; i < NUM_OBJECTS; i++) begin
        if (pass.objects[i].valid && distance[i] >= 1 && distance[i] >= rmin2 &&
            distance[i] <= r0_2)
          note("fake_in_alpha_window");
      end
    end

    // pT edges, on the candidate and in alpha
    if (!pass.fake[j] && (pt == 0 || pt == 1 || pt == 1022 || pt == 1023 || pt == 1024 ||
                          pt == CAND_PT_MAX || pt == CAND_PT_MAX + 1 || pt == PT_MAX)) begin
      note($sformatf("charged_pt_%0d", pt));
      if (in_alpha) note($sformatf("alpha_pt_%0d", pt));
    end
  endfunction

  // scenarios of one pass
  function void note_pass(wv_pf_pass pass, int valid_objects, bit any_used, bit any_primary);
    longint full_scale = alpha_of_sum(NUM_TRACKS * alpha_term(ALPHA_PT_MAX, 1));
    bit all_zero = 1'b1;
    foreach (pass.tracks[j]) if (pass.tracks[j] != '0) all_zero = 1'b0;
    note("pass");
    if (all_zero) note("missing_frame");
    if (!pass.vertex.valid) note("no_vertex_pass");
    if (valid_objects == 0 && any_used) note("all_invalid");
    if (valid_objects > 0 && valid_objects < NUM_OBJECTS) note("some_invalid");
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      if (!pass.objects[i].valid) continue;
      if (pass.alpha[i] == full_scale) note("alpha_full_scale");
      if (pass.alpha[i] == 0 && any_primary) note("alpha_zero");
      if (pass.alpha_terms[i] == 1 && pass.alpha_double[i] <= 256.0) note("alpha_single_small");
      if (pass.alpha_terms[i] == 1 && pass.alpha[i] == 0) note("alpha_single_floored");
      if (pass.linked[i] == NUM_TRACKS * PT_MAX) note("linked_full_scale");
      if (pass.alpha_terms[i] == NUM_TRACKS && pass.alpha_equal[i]) note_equal_terms(pass, i);
    end
  endfunction

  // sums of 16 equal terms, by pT and distance
  function void note_equal_terms(wv_pf_pass pass, int i);
    int pt = pass.alpha_term_pt[i];
    int distance = pass.alpha_term_distance[i];
    note("alpha_equal_terms");
    if (pass.alpha_double[i] < 1600.0) note("alpha_equal_terms_small");
    if (pt == 6 && distance == 137) note("alpha_equal_pt_6_dr2_137");
    if (pt == 10 && distance == 274) note("alpha_equal_pt_10_dr2_274");
    if (pt == 31 && distance == 2448) note("alpha_equal_pt_31_dr2_2448");
    if (pt >= 1 && pt <= SWEEP_PT_MAX) sweep_met[pt*(DR2_LIMIT+1)+distance] = 1'b1;
  endfunction

  // schedule of every planned pass, and the expected outputs cycle by cycle
  function void build_schedule();
    longint anchor = INITIAL_RESET_CYCLES;
    longint last = anchor;
    longint resets[$];
    bit previous_cut = 1'b0;
    bit previous_sums = 1'b0;

    // starts and resets
    for (int index = 0; index < passes.size(); index++) begin
      wv_pf_pass pass = passes[index];
      pass.number = index;
      pass.start = anchor + pass.spacing;
      anchor = pass.start;
      if (pass.start + HANDOFF_OFFSET > last) last = pass.start + HANDOFF_OFFSET;
      if (pass.reset_offset >= 0) begin
        resets.push_back(pass.start + pass.reset_offset);
        anchor = pass.start + pass.reset_offset + pass.reset_cycles;
        if (anchor > last) last = anchor;
      end
    end
    end_cycle = last + TAIL_CYCLES;

    // a reset cuts every pass that started before it, its own and the one before
    foreach (passes[index]) begin
      wv_pf_pass pass = passes[index];
      pass.cut = NEVER;
      foreach (resets[k]) begin
        if (resets[k] >= pass.start && resets[k] < pass.cut) pass.cut = resets[k];
      end
    end

    // reference, and what the first track of a pass meets
    foreach (passes[index]) begin
      wv_pf_pass pass = passes[index];
      bit complete = pass.start + HANDOFF_OFFSET <= pass.cut;
      evaluate(pass, complete);
      if (complete && previous_cut) begin
        note("after_reset_cut");
        if (!pass.used[0]) note("first_unused_after_cut");
      end
      if (complete && previous_sums && !pass.used[0]) note("first_unused_after_sums");
      previous_cut = pass.cut < pass.start + HANDOFF_OFFSET && pass.cut > pass.start + TRACK_OFFSET;
      if (previous_cut) note("reset_cut");
      previous_sums = 1'b0;
      foreach (pass.objects[i]) begin
        if (pass.linked[i] != 0 || pass.alpha[i] != 0) previous_sums = 1'b1;
      end
    end

    reset_low = new[end_cycle + 1];
    track_owner = new[end_cycle + 1];
    object_owner = new[end_cycle + 1];
    hold_owner = new[end_cycle + 1];
    fake_owner = new[end_cycle + 1];
    charged_owner = new[end_cycle + 1];
    handoff_owner = new[end_cycle + 1];
    for (longint n = 0; n <= end_cycle; n++) begin
      reset_low[n] = n < INITIAL_RESET_CYCLES;
      track_owner[n] = -1;
      object_owner[n] = -1;
      hold_owner[n] = -1;
      fake_owner[n] = -1;
      charged_owner[n] = -1;
      handoff_owner[n] = -1;
    end

    foreach (passes[index]) begin
      wv_pf_pass pass = passes[index];
      longint hold_end = pass.cut - 1;
      if (index + 1 < passes.size() && passes[index+1].start < hold_end)
        hold_end = passes[index+1].start;
      if (hold_end > end_cycle) hold_end = end_cycle;
      for (longint n = pass.start + TRACK_OFFSET; n <= hold_end; n++) hold_owner[n] = index;
      for (int j = 0; j < NUM_TRACKS; j++) begin
        longint n = pass.start + TRACK_OFFSET + j;
        if (n < pass.cut) track_owner[n] = index;
        n = pass.start + FAKE_OFFSET + j;
        if (n <= pass.cut && pass.fake[j]) fake_owner[n] = index;
        n = pass.start + CHARGED_OFFSET + j;
        if (n <= pass.cut) charged_owner[n] = index;
      end
      if (pass.start + TRACK_OFFSET < pass.cut) object_owner[pass.start+TRACK_OFFSET] = index;
      if (pass.start + HANDOFF_OFFSET <= pass.cut) handoff_owner[pass.start+HANDOFF_OFFSET] = index;
      if (pass.reset_offset >= 0) begin
        longint assert_cycle = pass.start + pass.reset_offset;
        for (longint n = assert_cycle; n < assert_cycle + pass.reset_cycles; n++)
        reset_low[n] = 1'b1;
      end
    end
    note_switches();
  endfunction

  // back-to-back passes and passes after a gap whose every field differs from the previous pass
  function void note_switches();
    for (int index = 1; index < passes.size(); index++) begin
      wv_pf_pass pass = passes[index];
      wv_pf_pass previous = passes[index-1];
      if (previous.cut != NEVER) continue;
      if (!differs_everywhere(previous, pass)) continue;
      if (pass.start + HANDOFF_OFFSET > pass.cut) continue;
      if (pass.spacing == PASS_SPACING) note("switch_back_to_back");
      else note("switch_after_gap");
    end
  endfunction

  function bit differs_everywhere(wv_pf_pass a, wv_pf_pass b);
    pass_cfg_t x = a.cfg;
    pass_cfg_t y = b.cfg;
    if (x.puppi_en == y.puppi_en || x.out_lane_id == y.out_lane_id || x.dz_max == y.dz_max ||
        x.quality_min == y.quality_min || x.r_em2 == y.r_em2 || x.r_had2 == y.r_had2 ||
        x.r0_2 == y.r0_2 || x.rmin2 == y.rmin2 || x.track_pt_max == y.track_pt_max ||
        x.ele_tol_shift == y.ele_tol_shift || x.photon_pt_min == y.photon_pt_min ||
        x.neutral_pt_min == y.neutral_pt_min || x.out_pt_min == y.out_pt_min ||
        x.alpha_zero_photon == y.alpha_zero_photon || x.slope_photon == y.slope_photon ||
        x.alpha_zero_neutral == y.alpha_zero_neutral || x.slope_neutral == y.slope_neutral)
      return 1'b0;
    if (a.vertex.valid == b.vertex.valid || a.vertex.z == b.vertex.z) return 1'b0;
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      if (a.objects[i].valid == b.objects[i].valid || a.objects[i].row == b.objects[i].row ||
          a.objects[i].col == b.objects[i].col || a.objects[i].energy == b.objects[i].energy)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // inputs of cycle n
  function void garbage_objects(output object_t [NUM_OBJECTS-1:0] objects);
    for (int i = 0; i < NUM_OBJECTS; i++) objects[i] = object_t'(random.next64());
  endfunction

  function pass_cfg_t garbage_cfg();
    logic [191:0] bits = {random.next64(), random.next64(), random.next64()};
    return pass_cfg_t'(bits[$bits(pass_cfg_t)-1:0]);
  endfunction

  function void inputs_at(longint n, output logic rst_n, output pass_track_t track,
                          output object_t [NUM_OBJECTS-1:0] objects, output vertex_t vertex,
                          output pass_cfg_t cfg);
    rst_n = !reset_low[n];
    track = pass_track_t'(random.next64());
    track.valid = 1'b0;
    garbage_objects(objects);
    vertex = vertex_t'(random.next64());
    cfg = garbage_cfg();
    if (track_owner[n] >= 0) begin
      wv_pf_pass pass = passes[track_owner[n]];
      int j = int'(n - pass.start - TRACK_OFFSET);
      track.valid = 1'b1;
      track.first = j == 0;
      track.index = TRACK_INDEX_W'(j);
      track.track = pass.tracks[j];
    end
    if (object_owner[n] >= 0) begin
      wv_pf_pass pass = passes[object_owner[n]];
      for (int i = 0; i < NUM_OBJECTS; i++) objects[i] = pass.objects[i];
    end
    if (hold_owner[n] >= 0) begin
      vertex = passes[hold_owner[n]].vertex;
      cfg = passes[hold_owner[n]].cfg;
    end
  endfunction

  function string where(longint n, wv_pf_pass pass);
    return $sformatf("cycle %0d, pass %0d (%s, start %0d)", n, pass.number, pass.label, pass.start);
  endfunction

  // outputs of cycle n
  function void check_cycle(longint n, charged_out_t charged, logic fake, logic handoff,
                            object_t [NUM_OBJECTS-1:0] objects,
                            logic [NUM_OBJECTS-1:0][LINKED_W-1:0] linked,
                            logic [NUM_OBJECTS-1:0][ALPHA_W-1:0] alpha, pass_cfg_t cfg);
    // fake pulses
    if (fake_owner[n] >= 0) begin
      wv_pf_pass pass = passes[fake_owner[n]];
      check(fake === 1'b1, $sformatf(
            "%s: no fake pulse for track %0d", where(n, pass), n - pass.start - FAKE_OFFSET));
    end else begin
      check(fake === 1'b0, $sformatf("cycle %0d: fake pulse %b where none is due", n, fake));
    end

    // charged candidates
    if (charged_owner[n] >= 0) begin
      wv_pf_pass pass = passes[charged_owner[n]];
      int j = int'(n - pass.start - CHARGED_OFFSET);
      candidate_t expected = pass.charged[j];
      check(charged.valid === 1'b1, $sformatf(
            "%s: charged candidate of track %0d not valid (%b)", where(n, pass), j, charged.valid));
      if (charged.valid === 1'b1) begin
        check(charged.index === TRACK_INDEX_W'(j), $sformatf(
              "%s: charged index %0d, expected %0d", where(n, pass), charged.index, j));
        check(charged.candidate === expected, $sformatf(
              "%s: track %0d %s gives %s, expected %s",
              where(
                  n, pass
              ),
              j,
              track_text(
                  pass.tracks[j]
              ),
              candidate_text(
                  charged.candidate
              ),
              candidate_text(
                  expected
              )
              ));
      end
    end else begin
      check(charged.valid === 1'b0, $sformatf(
            "cycle %0d: charged candidate valid (%b) where none is due", n, charged.valid));
    end

    // hand-off
    if (handoff_owner[n] >= 0) begin
      wv_pf_pass pass = passes[handoff_owner[n]];
      check(handoff === 1'b1, $sformatf("%s: no hand-off pulse (%b)", where(n, pass), handoff));
      check_handoff(n, pass, objects, linked, alpha, cfg);
    end else begin
      check(handoff === 1'b0, $sformatf("cycle %0d: hand-off pulse %b where none is due", n, handoff
            ));
    end
  endfunction

  function void check_handoff(longint n, wv_pf_pass pass, object_t [NUM_OBJECTS-1:0] objects,
                              logic [NUM_OBJECTS-1:0][LINKED_W-1:0] linked,
                              logic [NUM_OBJECTS-1:0][ALPHA_W-1:0] alpha, pass_cfg_t cfg);
    check(cfg === pass.cfg, $sformatf(
          "%s: hand-off settings %s, expected %s", where(n, pass), cfg_text(cfg), cfg_text(pass.cfg)
          ));
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      object_t expected = pass.objects[i];
      if (expected.valid) begin
        check(objects[i] === expected, $sformatf(
              "%s: hand-off object %0d %s, expected %s",
              where(
                  n, pass
              ),
              i,
              object_text(
                  objects[i]
              ),
              object_text(
                  expected
              )
              ));
        check(alpha[i] === ALPHA_W'(pass.alpha[i]), $sformatf(
              "%s: alpha of object %0d is %0d, expected %0d (%0d terms)",
              where(
                  n, pass
              ),
              i,
              alpha[i],
              pass.alpha[i],
              pass.alpha_terms[i]
              ));
      end else begin
        check(objects[i].valid === 1'b0, $sformatf(
              "%s: hand-off object %0d valid (%b), expected invalid",
              where(
                  n, pass
              ),
              i,
              objects[i].valid
              ));
      end
      check(linked[i] === LINKED_W'(pass.linked[i]), $sformatf(
            "%s: linked pT of object %0d is %0d, expected %0d",
            where(
                n, pass
            ),
            i,
            linked[i],
            pass.linked[i]
            ));
      if (pass.from_vectors) check_against_vectors(n, pass, i, linked[i], alpha[i]);
    end
  endfunction

  // alpha against the double-precision model, within max(1 %, 1/16) in pT^2 units
  function void check_against_vectors(longint n, wv_pf_pass pass, int i,
                                      logic [LINKED_W-1:0] linked, logic [ALPHA_W-1:0] alpha);
    real exact = pass.vector_alpha_double[i];
    real difference;
    real bound;
    check(longint'(linked) == pass.vector_linked[i], $sformatf(
          "%s: linked pT of object %0d is %0d, the model has %0d",
          where(
              n, pass
          ),
          i,
          linked,
          pass.vector_linked[i]
          ));
    linked_compared++;
    if (!pass.objects[i].valid) return;
    difference = real'(alpha) - exact;
    if (difference < 0.0) difference = -difference;
    bound = 0.01 * exact;
    if (bound < 16.0) bound = 16.0;
    check(difference <= bound, $sformatf(
          "%s, case %s pass %0d: alpha of object %0d is %0.4f, double %0.6f, off by %0.6f > %0.6f",
          where(
              n, pass
          ),
          pass.vector_case,
          pass.vector_index,
          i,
          real'(alpha) / 256.0,
          exact / 256.0,
          difference / 256.0,
          bound / 256.0
          ));
    alpha_compared++;
    if (difference / bound > worst_share) begin
      worst_share = difference / bound;
      worst_where = $sformatf(
          "case %s pass %0d object %0d, alpha %0.6f, exact %0.6f",
          pass.vector_case,
          pass.vector_index,
          i,
          real'(alpha) / 256.0,
          exact / 256.0
      );
    end
    if (exact >= 1600.0) begin
      if (difference / exact > worst_relative) worst_relative = difference / exact;
    end else if (difference / 256.0 > worst_absolute) begin
      worst_absolute = difference / 256.0;
    end
  endfunction

  // passes of one case of the model's vectors
  function void load_vectors(string name);
    string meta_path = {vector_dir, "/pf_alpha_", name, ".meta.hex"};
    string pass_path = {vector_dir, "/pf_alpha_", name, ".passes.hex"};
    logic [63:0] meta[$];
    logic [63:0] words[$];
    int count;
    read_words(meta_path, meta);
    if (meta.size() < 3 || meta[0] !== 64'(VECTOR_MAGIC)) begin
      fail($sformatf("no vectors in %s", meta_path));
      return;
    end
    count = int'(meta[1]);
    check(int'(meta[2]) == RECORD_WORDS, $sformatf(
          "%s: records of %0d words, the bench reads %0d", meta_path, meta[2], RECORD_WORDS));
    read_words(pass_path, words);
    if (count < 1 || words.size() != count * RECORD_WORDS) begin
      fail($sformatf(
           "%s holds %0d words, expected %0d passes of %0d",
           pass_path,
           words.size(),
           count,
           RECORD_WORDS
           ));
      return;
    end
    for (int index = 0; index < count; index++) add_vector_pass(name, index, words);
    note($sformatf("vector_case_%s", name));
  endfunction

  function void read_words(string path, ref logic [63:0] words[$]);
    int fd = $fopen(path, "r");
    logic [63:0] word;
    if (fd == 0) begin
      fail($sformatf("%s cannot be opened", path));
      return;
    end
    while ($fscanf(fd, "%h", word) == 1) words.push_back(word);
    $fclose(fd);
  endfunction

  function void add_vector_pass(string name, int index, ref logic [63:0] words[$]);
    wv_pf_pass pass = new($sformatf("vectors %s %0d", name, index));
    int base = index * RECORD_WORDS;
    logic [63:0] settings[NUM_SETTINGS];
    logic [63:0] word0;
    pass.spacing = int'(words[base+RECORD_SPACING]);
    for (int k = 0; k < NUM_SETTINGS; k++) settings[k] = words[base+RECORD_SETTINGS+k];
    pass.cfg = cfg_of_words(settings);
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      pass.objects[i] = object_of_word(i, words[base+RECORD_CALO+i]);
      pass.vector_linked[i] = longint'(words[base+RECORD_LINKED+i]);
      pass.vector_alpha[i] = longint'(words[base+RECORD_ALPHA+i]);
      pass.vector_alpha_double[i] = $bitstoreal(words[base+RECORD_ALPHA_DOUBLE+i]);
    end
    for (int j = 0; j < NUM_TRACKS; j++) pass.tracks[j] = words[base+RECORD_TRACKS+j][TRACK_W-1:0];
    word0 = words[base+RECORD_TRACKS];
    pass.vertex.z = word0[VERTEX_Z_LSB+:Z_W];
    pass.vertex.valid = word0[VERTEX_VALID_BIT];
    pass.from_vectors = 1'b1;
    pass.vector_case = name;
    pass.vector_index = index;
    check(pass.spacing >= PASS_SPACING, $sformatf(
          "case %s pass %0d: spacing %0d below %0d", name, index, pass.spacing, PASS_SPACING));
    if (pass.spacing < PASS_SPACING) pass.spacing = PASS_SPACING;

    // the bench's reference and the model must agree before the design is asked
    evaluate(pass, 1'b0);
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      real difference = pass.alpha_double[i] - pass.vector_alpha_double[i];
      if (difference < 0.0) difference = -difference;
      check(pass.linked[i] == pass.vector_linked[i], $sformatf(
            "bench reference: case %s pass %0d object %0d linked pT %0d, the model has %0d",
            name,
            index,
            i,
            pass.linked[i],
            pass.vector_linked[i]
            ));
      if (!pass.objects[i].valid) continue;
      check(pass.alpha[i] == pass.vector_alpha[i], $sformatf(
            "bench reference: case %s pass %0d object %0d alpha %0d, the model has %0d",
            name,
            index,
            i,
            pass.alpha[i],
            pass.vector_alpha[i]
            ));
      check(difference <= 1.0e-9 * (pass.alpha_double[i] + 1.0), $sformatf(
            "bench reference: case %s pass %0d object %0d double alpha %f, the model has %f",
            name,
            index,
            i,
            pass.alpha_double[i],
            pass.vector_alpha_double[i]
            ));
    end
    passes.push_back(pass);
  endfunction

  `include "wv_pf_core_tests.svh"

endclass
