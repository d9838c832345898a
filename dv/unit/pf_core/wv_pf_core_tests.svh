// settings

function pass_cfg_t default_cfg();
  pass_cfg_t cfg;
  cfg.puppi_en = 1'b1;
  cfg.out_lane_id = OUT_LANE_ID_RESET;
  cfg.dz_max = DZ_MAX_RESET;
  cfg.quality_min = QUALITY_MIN_RESET;
  cfg.r_em2 = R_EM2_RESET;
  cfg.r_had2 = R_HAD2_RESET;
  cfg.r0_2 = R0_2_RESET;
  cfg.rmin2 = RMIN2_RESET;
  cfg.track_pt_max = TRACK_PT_MAX_RESET;
  cfg.ele_tol_shift = ELE_TOL_SHIFT_RESET;
  cfg.photon_pt_min = PHOTON_PT_MIN_RESET;
  cfg.neutral_pt_min = NEUTRAL_PT_MIN_RESET;
  cfg.out_pt_min = OUT_PT_MIN_RESET;
  cfg.alpha_zero_photon = ALPHA_ZERO_RESET;
  cfg.slope_photon = SLOPE_RESET;
  cfg.alpha_zero_neutral = ALPHA_ZERO_RESET;
  cfg.slope_neutral = SLOPE_RESET;
  return cfg;
endfunction

function int random_window(int typical);
  case (random.below(
      10
  ))
    0: return 0;
    1: return random.range(0, DR2_FIELD_MAX);
    2: return random.range(0, 8);
    default: return random.range(0, typical);
  endcase
endfunction

// settings of a region, mostly near the reset values and now and then anywhere
function pass_cfg_t random_cfg();
  pass_cfg_t cfg = garbage_cfg();
  cfg.r_em2  = DR2_W'(random_window(40));
  cfg.r_had2 = DR2_W'(random_window(300));
  cfg.r0_2   = DR2_W'(random_window(600));
  cfg.rmin2  = DR2_W'(random.chance(70) ? random.range(0, 4) : random_window(100));
  case (random.below(
      6
  ))
    0: cfg.dz_max = DZ_W'(random.range(0, DZ_FIELD_MAX));
    1: cfg.dz_max = random.chance(50) ? '0 : DZ_W'(DZ_FIELD_MAX);
    default: cfg.dz_max = DZ_W'(random.range(0, 64));
  endcase
  cfg.quality_min = QUALITY_W'(random.chance(70) ? random.range(0, 2) : random.range(0, 7));
  case (random.below(
      5
  ))
    0, 1: cfg.track_pt_max = PT_W'(PT_MAX);
    2: cfg.track_pt_max = PT_W'(random.range(0, PT_MAX));
    default: cfg.track_pt_max = PT_W'(random.range(0, 3000));
  endcase
  return cfg;
endfunction

// a setting of every field that differs from the given one
function pass_cfg_t differing_cfg(pass_cfg_t previous);
  pass_cfg_t cfg = random_cfg();
  if (cfg.puppi_en == previous.puppi_en) cfg.puppi_en = ~cfg.puppi_en;
  if (cfg.out_lane_id == previous.out_lane_id) cfg.out_lane_id ^= 4'h5;
  if (cfg.dz_max == previous.dz_max) cfg.dz_max ^= DZ_W'(3);
  if (cfg.quality_min == previous.quality_min) cfg.quality_min ^= 3'd1;
  if (cfg.r_em2 == previous.r_em2) cfg.r_em2 ^= DR2_W'(1);
  if (cfg.r_had2 == previous.r_had2) cfg.r_had2 ^= DR2_W'(2);
  if (cfg.r0_2 == previous.r0_2) cfg.r0_2 ^= DR2_W'(4);
  if (cfg.rmin2 == previous.rmin2) cfg.rmin2 ^= DR2_W'(1);
  if (cfg.track_pt_max == previous.track_pt_max) cfg.track_pt_max ^= PT_W'(16'h0101);
  if (cfg.ele_tol_shift == previous.ele_tol_shift) cfg.ele_tol_shift ^= 5'd1;
  if (cfg.photon_pt_min == previous.photon_pt_min) cfg.photon_pt_min ^= 21'd1;
  if (cfg.neutral_pt_min == previous.neutral_pt_min) cfg.neutral_pt_min ^= 21'd1;
  if (cfg.out_pt_min == previous.out_pt_min) cfg.out_pt_min ^= 21'd1;
  if (cfg.alpha_zero_photon == previous.alpha_zero_photon) cfg.alpha_zero_photon ^= 8'h11;
  if (cfg.slope_photon == previous.slope_photon) cfg.slope_photon ^= 8'h22;
  if (cfg.alpha_zero_neutral == previous.alpha_zero_neutral) cfg.alpha_zero_neutral ^= 8'h44;
  if (cfg.slope_neutral == previous.slope_neutral) cfg.slope_neutral ^= 8'h88;
  return cfg;
endfunction

// objects

function int random_energy(int index);
  int limit = index < int'(EG_FIRST) ? J_MAX : G_MAX;
  case (random.below(
      4
  ))
    0: return random.range(0, limit);
    1: return random.range(0, 100);
    default: return random.range(0, 40000);
  endcase
endfunction

function object_t make_object(int index, int col, int row, int energy);
  object_t object;
  object.valid = 1'b1;
  object.col = COL_W'(col);
  object.row = ROW_W'(row);
  object.energy = ENERGY_W'(energy);
  if (index >= int'(EG_FIRST)) object.energy[ENERGY_W-1:G_W] = '0;
  return object;
endfunction

// an object that takes part in nothing, with garbage in its other fields
function object_t invalid_object(int index);
  object_t object = object_t'(random.next64());
  object.valid = 1'b0;
  if (index >= int'(EG_FIRST)) object.energy[ENERGY_W-1:G_W] = '0;
  return object;
endfunction

function void random_objects(wv_pf_pass pass, int valid_percent);
  for (int i = 0; i < NUM_OBJECTS; i++) begin
    if (random.chance(valid_percent))
      pass.objects[i] = make_object(
          i, random.range(0, GRID_MAX), random.range(0, GRID_MAX), random_energy(i)
      );
    else pass.objects[i] = invalid_object(i);
  end
endfunction

function int valid_object_count(wv_pf_pass pass);
  int count = 0;
  foreach (pass.objects[i]) if (pass.objects[i].valid) count++;
  return count;
endfunction

function int random_valid_object(wv_pf_pass pass);
  int count = valid_object_count(pass);
  int pick;
  if (count == 0) return -1;
  pick = random.range(0, count - 1);
  foreach (pass.objects[i]) begin
    if (pass.objects[i].valid) begin
      if (pick == 0) return i;
      pick--;
    end
  end
  return -1;
endfunction

// tracks

function int random_pt();
  case (random.below(
      8
  ))
    0: return random.range(0, 20);
    1: return random.range(0, PT_MAX);
    2: return random.range(1000, 1050);
    3: return random.range(16370, 16400);
    4: return PT_MAX;
    default: return random.range(0, 3000);
  endcase
endfunction

function logic [Z_W-1:0] z_value(int value);
  return Z_W'(value);
endfunction

// a z0 within DZ_MAX of the vertex
function logic [Z_W-1:0] z_primary(wv_pf_pass pass);
  int vertex = signed_z(pass.vertex.z);
  int dz = int'(pass.cfg.dz_max);
  int low = vertex - dz < Z_MIN ? Z_MIN : vertex - dz;
  int high = vertex + dz > Z_MAX ? Z_MAX : vertex + dz;
  if (!pass.vertex.valid) return z_value(random.range(Z_MIN, Z_MAX));
  return z_value(random.range(low, high));
endfunction

function logic [Z_W-1:0] z_random(wv_pf_pass pass);
  int vertex = signed_z(pass.vertex.z);
  int dz = int'(pass.cfg.dz_max);
  int value;
  case (random.below(
      4
  ))
    0: value = random.range(Z_MIN, Z_MAX);
    1: value = vertex + (random.chance(50) ? dz + 1 : -dz - 1);
    2: value = vertex + (random.chance(50) ? dz : -dz);
    default: return z_primary(pass);
  endcase
  if (value < Z_MIN || value > Z_MAX) return z_primary(pass);
  return z_value(value);
endfunction

// a used track from the primary vertex, placed by the caller
function track_t primary_track(wv_pf_pass pass, int pt);
  track_t track;
  track.valid = 1'b1;
  track.charge = random.below(2) == 1;
  track.quality = QUALITY_W'(random.range(int'(pass.cfg.quality_min), QUALITY_MAX));
  track.z0 = z_primary(pass);
  track.eta = POS_W'(random.range(0, COORD_MAX));
  track.phi = POS_W'(random.range(0, COORD_MAX));
  track.pt = PT_W'(pt);
  return track;
endfunction

function bit offset_allowed(object_t object, int deta, int dphi);
  int eta = object_eta(object) + deta;
  int phi = object_phi(object) + dphi;
  return eta >= 0 && eta <= COORD_MAX && phi >= 0 && phi <= COORD_MAX;
endfunction

// number of track positions at squared distance d from the object
function int offsets_at(object_t object, int distance);
  int count = 0;
  for (int deta = -COORD_MAX; deta <= COORD_MAX; deta++) begin
    int rest = distance - deta * deta;
    int dphi;
    if (rest < 0) continue;
    dphi = 0;
    while ((dphi + 1) * (dphi + 1) <= rest) dphi++;
    if (dphi * dphi != rest) continue;
    if (offset_allowed(object, deta, dphi)) count++;
    if (dphi != 0 && offset_allowed(object, deta, -dphi)) count++;
  end
  return count;
endfunction

// moves the track to a random position at squared distance d from the object
function bit place(inout track_t track, input object_t object, input int distance);
  int count = offsets_at(object, distance);
  int pick;
  if (count == 0) return 1'b0;
  pick = random.range(0, count - 1);
  for (int deta = -COORD_MAX; deta <= COORD_MAX; deta++) begin
    int rest = distance - deta * deta;
    int dphi;
    if (rest < 0) continue;
    dphi = 0;
    while ((dphi + 1) * (dphi + 1) <= rest) dphi++;
    if (dphi * dphi != rest) continue;
    for (int sign = 0; sign < 2; sign++) begin
      int offset = sign == 0 ? dphi : -dphi;
      if (sign == 1 && dphi == 0) continue;
      if (!offset_allowed(object, deta, offset)) continue;
      if (pick == 0) begin
        track.eta = POS_W'(object_eta(object) + deta);
        track.phi = POS_W'(object_phi(object) + offset);
        return 1'b1;
      end
      pick--;
    end
  end
  return 1'b0;
endfunction

// moves the track to a random position with low <= ΔR² <= high from the object
function bit place_between(inout track_t track, input object_t object, input int low,
                           input int high);
  int reach = 0;
  while ((reach + 1) * (reach + 1) <= high) reach++;
  for (int attempt = 0; attempt < 500; attempt++) begin
    int deta = random.range(-reach, reach);
    int dphi = random.range(-reach, reach);
    int distance = deta * deta + dphi * dphi;
    if (distance < low || distance > high || !offset_allowed(object, deta, dphi)) continue;
    track.eta = POS_W'(object_eta(object) + deta);
    track.phi = POS_W'(object_phi(object) + dphi);
    return 1'b1;
  end
  return 1'b0;
endfunction

function void place_near(inout track_t track, input object_t object, input int radius);
  int eta = object_eta(object) + random.range(-radius, radius);
  int phi = object_phi(object) + random.range(-radius, radius);
  track.eta = POS_W'(eta < 0 ? 0 : (eta > COORD_MAX ? COORD_MAX : eta));
  track.phi = POS_W'(phi < 0 ? 0 : (phi > COORD_MAX ? COORD_MAX : phi));
endfunction

function track_t random_track(wv_pf_pass pass);
  track_t track = primary_track(pass, random_pt());
  int object = random_valid_object(pass);
  track.z0 = z_random(pass);
  if (random.chance(15)) track.quality = QUALITY_W'(random.range(0, QUALITY_MAX));
  if (random.chance(8)) track.valid = 1'b0;
  if (object >= 0 && random.chance(75))
    place_near(track, pass.objects[object], random.range(0, 14));
  return track;
endfunction

function track_t unused_track();
  track_t track = track_t'(random.next64());
  track.valid = 1'b0;
  return track;
endfunction

// passes

function wv_pf_pass new_pass(string label, int spacing = PASS_SPACING);
  wv_pf_pass pass = new(label);
  pass.spacing = spacing;
  pass.cfg = default_cfg();
  pass.vertex.valid = 1'b1;
  pass.vertex.z = z_value(random.range(Z_MIN, Z_MAX));
  for (int i = 0; i < NUM_OBJECTS; i++) pass.objects[i] = invalid_object(i);
  for (int j = 0; j < NUM_TRACKS; j++) pass.tracks[j] = unused_track();
  return pass;
endfunction

function int random_spacing();
  case (random.below(
      10
  ))
    0, 1: return random.range(PASS_SPACING + 1, PASS_SPACING + 8);
    2: return random.range(PASS_SPACING + 9, 4 * PASS_SPACING);
    default: return PASS_SPACING;
  endcase
endfunction

function wv_pf_pass random_pass(string label, int spacing);
  wv_pf_pass pass = new_pass(label, spacing);
  pass.cfg = random_cfg();
  pass.vertex.valid = random.chance(85);
  random_objects(pass, random.chance(5) ? 0 : random.range(30, 100));
  if (random.chance(5)) begin
    foreach (pass.tracks[j]) pass.tracks[j] = '0;
  end else begin
    foreach (pass.tracks[j]) pass.tracks[j] = random_track(pass);
  end
  return pass;
endfunction

function void shuffle(ref int values[]);
  for (int k = values.size() - 1; k > 0; k--) begin
    int other = random.range(0, k);
    int swap = values[k];
    values[k] = values[other];
    values[other] = swap;
  end
endfunction

function void queue(wv_pf_pass pass);
  passes.push_back(pass);
endfunction

// random tracks, objects and settings, back to back and with gaps
function void plan_random();
  for (int count = 0; count < 300; count++) queue(random_pass("random", random_spacing()));
endfunction

function void check_random();
  expect_seen("em_link", 20);
  expect_seen("jet_link", 20);
  expect_seen("unlinked", 20);
  expect_seen("fake", 5);
  expect_seen("electron", 5);
  expect_seen("hadron", 20);
  expect_seen("pile_up", 20);
  expect_seen("missing_frame");
  expect_seen("all_invalid");
  expect_seen("no_vertex_pass");
endfunction

// a position from which every squared distance of the edges can be reached
function bit edges_reachable(object_t object, int values[$]);
  foreach (values[k]) begin
    if (values[k] < 0) continue;
    if (values[k] > DR2_LIMIT) return 1'b0;
    if (offsets_at(object, values[k]) == 0) return 1'b0;
  end
  return 1'b1;
endfunction

function int reachable_edge(object_t object, int low, int high, bit below);
  for (int attempt = 0; attempt < 200; attempt++) begin
    int value = random.range(low, high);
    int values[$];
    values.push_back(value);
    values.push_back(below ? value - 1 : value + 1);
    if (edges_reachable(object, values)) return value;
  end
  return below ? 1 : 4;
endfunction

// one e/gamma cluster and one jet at the same place, and a track at every distance up to the
// last edge and past it
function void sweep_distances(string label, pass_cfg_t cfg, int col, int row, int limit);
  wv_pf_pass pass = null;
  int em = random.range(EG_FIRST, NUM_OBJECTS - 1);
  int jet = random.range(0, NUM_JETS - 1);
  object_t target = make_object(em, col, row, random_energy(em));
  int slot = NUM_TRACKS;
  for (int distance = 0; distance <= limit; distance++) begin
    track_t track;
    if (offsets_at(target, distance) == 0) continue;
    if (slot == NUM_TRACKS) begin
      pass = new_pass(label, random_spacing());
      pass.cfg = cfg;
      pass.objects[em] = target;
      pass.objects[jet] = make_object(jet, col, row, random_energy(jet));
      queue(pass);
      slot = 0;
    end
    track = primary_track(pass, random_pt());
    void'(place(track, target, distance));
    pass.tracks[slot] = track;
    slot++;
  end
endfunction

// tracks right at the window edges of settings that the sweep cannot reach
function void edge_tracks(string label, pass_cfg_t cfg, int col, int row, int distances[$]);
  wv_pf_pass pass = new_pass(label, random_spacing());
  int em = random.range(EG_FIRST, NUM_OBJECTS - 1);
  int jet = random.range(0, NUM_JETS - 1);
  object_t target = make_object(em, col, row, random_energy(em));
  int slot = 0;
  pass.cfg = cfg;
  pass.objects[em] = target;
  pass.objects[jet] = make_object(jet, col, row, random_energy(jet));
  foreach (distances[k]) begin
    for (int copy = 0; copy < 2 && slot < NUM_TRACKS; copy++) begin
      track_t track = primary_track(pass, random_pt());
      if (!place(track, target, distances[k])) continue;
      pass.tracks[slot] = track;
      slot++;
    end
  end
  queue(pass);
endfunction

function void plan_distances();
  for (int set = 0; set < 10; set++) begin
    pass_cfg_t cfg = default_cfg();
    int col = random.range(6, 9);
    int row = random.range(6, 9);
    object_t probe = make_object(EG_FIRST, col, row, 0);
    int limit;
    cfg.puppi_en = random.below(2) == 1;
    cfg.out_lane_id = 4'(random.below(16));
    case (set)
      0: ;
      1: begin
        // e/gamma window wider than the jet window
        cfg.r_em2  = DR2_W'(reachable_edge(probe, 40, 120, 1'b0));
        cfg.r_had2 = DR2_W'(reachable_edge(probe, 2, 36, 1'b0));
      end
      2: begin
        // ΔR² = 0 inside the alpha window bounds
        cfg.rmin2 = '0;
        cfg.r0_2  = DR2_W'(reachable_edge(probe, 20, 200, 1'b0));
      end
      3: begin
        // every window closed but ΔR² = 0
        cfg.r_em2  = '0;
        cfg.r_had2 = '0;
        cfg.rmin2  = '0;
        cfg.r0_2   = '0;
      end
      4: begin
        // an empty alpha window
        cfg.rmin2 = DR2_W'(reachable_edge(probe, 50, 100, 1'b1));
        cfg.r0_2  = DR2_W'(reachable_edge(probe, 10, 40, 1'b0));
      end
      default: begin
        cfg.r_em2  = DR2_W'(reachable_edge(probe, 1, 60, 1'b0));
        cfg.r_had2 = DR2_W'(reachable_edge(probe, 20, 400, 1'b0));
        cfg.rmin2  = DR2_W'(reachable_edge(probe, 2, 60, 1'b1));
        cfg.r0_2   = DR2_W'(reachable_edge(probe, 60, 600, 1'b0));
        if (set == 9) cfg.track_pt_max = PT_W'(random.range(0, 2000));
      end
    endcase
    limit = int'(cfg.r_em2);
    if (int'(cfg.r_had2) > limit) limit = int'(cfg.r_had2);
    if (int'(cfg.r0_2) > limit) limit = int'(cfg.r0_2);
    sweep_distances($sformatf("distances set %0d", set), cfg, col, row, limit + 2);
  end

  // the largest distances, from an object in a corner
  for (int set = 0; set < 4; set++) begin
    pass_cfg_t cfg = default_cfg();
    int far[$];
    // the distances above 7,300 that a track can have from the last tower
    far = '{DR2_LIMIT, 7565, 7444, 7442, 7325, 7321};
    case (set)
      0: begin
        cfg.r_em2  = DR2_W'(7442);
        cfg.r_had2 = DR2_W'(7565);
        cfg.rmin2  = DR2_W'(7444);
        cfg.r0_2   = DR2_W'(DR2_LIMIT);
      end
      1: begin
        cfg.r_em2  = DR2_W'(DR2_LIMIT - 1);
        cfg.r_had2 = DR2_W'(DR2_LIMIT);
        cfg.rmin2  = DR2_W'(DR2_LIMIT);
        cfg.r0_2   = DR2_W'(DR2_FIELD_MAX);
      end
      2: begin
        cfg.r_em2  = DR2_W'(DR2_FIELD_MAX);
        cfg.r_had2 = DR2_W'(DR2_FIELD_MAX);
        cfg.rmin2  = DR2_W'(7565);
        cfg.r0_2   = DR2_W'(7565);
      end
      default: begin
        cfg.r_em2  = '0;
        cfg.r_had2 = DR2_W'(7564);
        cfg.rmin2  = '0;
        cfg.r0_2   = DR2_W'(7443);
      end
    endcase
    edge_tracks($sformatf("distances far %0d", set), cfg, GRID_MAX, GRID_MAX, far);
  end
endfunction

function void check_distances();
  expect_seen("em_edge_in");
  expect_seen("em_edge_out");
  expect_seen("jet_edge_in");
  expect_seen("jet_edge_out");
  expect_seen("alpha_rmin_in");
  expect_seen("alpha_rmin_out");
  expect_seen("alpha_r0_in");
  expect_seen("alpha_r0_out");
  expect_seen("alpha_distance_zero");
  expect_seen("distance_zero");
endfunction

// pairs of objects at one distance from a track
function void plan_ties();
  for (int count = 0; count < 40; count++) begin
    wv_pf_pass pass = new_pass("ties", random_spacing());
    int em[] = new[NUM_EG];
    int jet[] = new[NUM_JETS];
    bit em_apart = random.below(2) == 1;
    bit jet_apart = random.below(2) == 1;
    int slot = 0;
    foreach (em[k]) em[k] = EG_FIRST + k;
    foreach (jet[k]) jet[k] = k;
    shuffle(em);
    shuffle(jet);
    pass.cfg.r_em2 = DR2_W'(random.range(16, 40));
    pass.cfg.r_had2 = DR2_W'(random.range(int'(pass.cfg.r_em2), 200));
    pass.cfg.r0_2 = DR2_W'(random.range(0, 300));
    pass.cfg.rmin2 = DR2_W'(random.range(0, 3));

    // two e/gamma clusters at one place or one tower apart
    pass.objects[em[0]] = make_object(em[0], 2, 2, random_energy(em[0]));
    pass.objects[em[1]] = make_object(em[1], em_apart ? 3 : 2, 2, random_energy(em[1]));
    // two jets likewise
    pass.objects[jet[0]] = make_object(jet[0], 2, 12, random_energy(jet[0]));
    pass.objects[jet[1]] = make_object(jet[1], jet_apart ? 3 : 2, 12, random_energy(jet[1]));
    // a jet and, one tower away, an e/gamma cluster
    pass.objects[jet[2]] = make_object(jet[2], 12, 6, random_energy(jet[2]));
    pass.objects[em[2]] = make_object(em[2], 13, 6, random_energy(em[2]));
    // three e/gamma clusters at one place, the lowest invalid now and then
    pass.objects[em[3]] = make_object(em[3], 12, 13, random_energy(em[3]));
    pass.objects[em[4]] = make_object(em[4], 12, 13, random_energy(em[4]));
    pass.objects[em[5]] = make_object(em[5], 12, 13, random_energy(em[5]));
    if (random.chance(30)) begin
      int lowest = em[3] < em[4] ? em[3] : em[4];
      if (em[5] < lowest) lowest = em[5];
      pass.objects[lowest].valid = 1'b0;
    end

    while (slot < NUM_TRACKS) begin
      track_t track = primary_track(pass, random_pt());
      int offset = random.range(-3, 3);
      case (slot % 4)
        0: begin
          track.eta = POS_W'(em_apart ? 12 : 10 + random.range(-2, 2));
          track.phi = POS_W'(10 + (em_apart ? offset : random.range(-2, 2)));
        end
        1: begin
          track.eta = POS_W'(jet_apart ? 12 : 10 + random.range(-4, 4));
          track.phi = POS_W'(50 + (jet_apart ? offset : random.range(-4, 4)));
        end
        2: begin
          // on the jet, four quarter towers short of the cluster
          track.eta = POS_W'(50 + random.range(-1, 0));
          track.phi = POS_W'(26 + random.range(-1, 1));
        end
        default: begin
          track.eta = POS_W'(50 + random.range(-3, 3));
          track.phi = POS_W'(54 + random.range(-3, 3));
        end
      endcase
      pass.tracks[slot] = track;
      slot++;
    end
    queue(pass);
  end
endfunction

function void check_ties();
  expect_seen("em_tie", 20);
  expect_seen("jet_tie", 20);
  expect_seen("em_over_nearer_jet", 20);
endfunction

// pT at the field limits, the track pT limit and alpha at its extremes
function void plan_full_scale();
  int pt_levels[$] = '{
      PT_MAX,
      CAND_PT_MAX + 1,
      CAND_PT_MAX,
      CAND_PT_MAX - 1,
      1024,
      1023,
      1022,
      1,
      0
  };
  int limits[$] = '{0, 1, 1023, 1024, CAND_PT_MAX, 40000, PT_MAX - 1, PT_MAX};
  int corner[2];

  // the largest linked sum, one jet and 16 tracks of full pT
  for (int count = 0; count < 2; count++) begin
    wv_pf_pass pass = new_pass("full scale linked");
    int jet = random.range(0, NUM_JETS - 1);
    pass.objects[jet] = make_object(jet, random.range(1, 14), random.range(1, 14), J_MAX);
    foreach (pass.tracks[j]) begin
      pass.tracks[j] = primary_track(pass, PT_MAX);
      void'(place_between(pass.tracks[j], pass.objects[jet], 0, R_HAD2_RESET));
    end
    queue(pass);
  end

  // pT levels, linked and in the alpha window
  for (int count = 0; count < 6; count++) begin
    wv_pf_pass pass = new_pass("full scale levels", random_spacing());
    random_objects(pass, 100);
    pass.cfg.r0_2   = DR2_W'(400);
    pass.cfg.r_had2 = DR2_W'(100);
    foreach (pass.tracks[j]) begin
      int object = random_valid_object(pass);
      pass.tracks[j] = primary_track(pass, pt_levels[(j+count)%pt_levels.size()]);
      void'(place_between(pass.tracks[j], pass.objects[object], 1, 9));
    end
    queue(pass);
  end

  // the track pT limit, unlinked and linked, in and out of the alpha window
  foreach (limits[k]) begin
    for (int count = 0; count < 2; count++) begin
      wv_pf_pass pass = new_pass("full scale pT limit", random_spacing());
      int jet = random.range(0, NUM_JETS - 1);
      int em = random.range(EG_FIRST, NUM_OBJECTS - 1);
      pass.cfg.track_pt_max = PT_W'(limits[k]);
      pass.cfg.r_em2 = DR2_W'(2);
      pass.cfg.r_had2 = DR2_W'(8);
      pass.cfg.r0_2 = DR2_W'(200);
      pass.objects[jet] = make_object(jet, 3, 3, random_energy(jet));
      pass.objects[em] = make_object(em, 11, 11, random_energy(em));
      foreach (pass.tracks[j]) begin
        int pt = limits[k] + (j % 2);
        if (pt > PT_MAX) pt = limits[k] - (j % 2);
        pass.tracks[j] = primary_track(pass, pt);
        case (j / 4)
          // linked
          0: void'(place(pass.tracks[j], pass.objects[j%4<2?jet : em], random.range(0, 2)));
          // unlinked, in the alpha window of the jet
          1: void'(place_between(pass.tracks[j], pass.objects[jet], 9, 200));
          // unlinked, far from both
          2: begin
            pass.tracks[j].eta = POS_W'(random.range(0, 6));
            pass.tracks[j].phi = POS_W'(random.range(56, 63));
          end
          default: void'(place_between(pass.tracks[j], pass.objects[em], 3, 200));
        endcase
      end
      queue(pass);
    end
  end

  // alpha at full scale, 16 tracks at ΔR² = 1
  for (int count = 0; count < 4; count++) begin
    wv_pf_pass pass = new_pass("full scale alpha", random_spacing());
    int object = random.range(0, NUM_OBJECTS - 1);
    pass.objects[object] = make_object(object, random.range(0, GRID_MAX), random.range(0, GRID_MAX),
                                       random_energy(object));
    pass.cfg.rmin2 = DR2_W'(count % 2);
    pass.cfg.r0_2 = DR2_W'(count < 2 ? 1 : random.range(1, DR2_FIELD_MAX));
    foreach (pass.tracks[j]) begin
      int pt = count == 0 ? 1023 : (random.chance(50) ? PT_MAX : random.range(1023, PT_MAX));
      pass.tracks[j] = primary_track(pass, pt);
      void'(place(pass.tracks[j], pass.objects[object], 1));
    end
    queue(pass);
  end

  // alpha at zero: an empty window, tracks outside it, fakes and pile-up
  for (int count = 0; count < 4; count++) begin
    wv_pf_pass pass = new_pass("full scale alpha zero", random_spacing());
    random_objects(pass, 100);
    pass.cfg.r_em2 = '0;
    pass.cfg.r_had2 = '0;
    pass.cfg.rmin2 = DR2_W'(count == 0 ? 200 : 1);
    pass.cfg.r0_2 = DR2_W'(count == 0 ? 100 : 1);
    pass.cfg.track_pt_max = PT_W'(count == 2 ? 10 : PT_MAX);
    pass.cfg.dz_max = '0;
    pass.vertex.valid = 1'b1;
    pass.vertex.z = '0;
    foreach (pass.tracks[j]) begin
      int object = random_valid_object(pass);
      pass.tracks[j] = primary_track(pass, random.range(11, PT_MAX));
      pass.tracks[j].z0 = '0;
      void'(place_between(pass.tracks[j], pass.objects[object], count == 0 ? 1 : 2, 200));
      if (count == 3) begin
        void'(place_between(pass.tracks[j], pass.objects[object], 1, 1));
        pass.tracks[j].z0 = z_value(random.chance(50) ? 1 : -1);
      end
    end
    queue(pass);
  end

  // the smallest terms: pT 1 far out, one term per object
  for (int count = 0; count < 4; count++) begin
    wv_pf_pass pass = new_pass("full scale alpha small", random_spacing());
    corner[0] = count == 0 || random.chance(50) ? GRID_MAX : 0;
    corner[1] = count == 0 || random.chance(50) ? GRID_MAX : 0;
    pass.cfg.r_had2 = '0;
    pass.cfg.r_em2 = '0;
    pass.cfg.rmin2 = DR2_W'(1);
    pass.cfg.r0_2 = DR2_W'(DR2_FIELD_MAX);
    pass.objects[count] = make_object(count, corner[0], corner[1], random_energy(count));
    pass.tracks[0] = primary_track(pass, 1);
    case (count)
      0: void'(place(pass.tracks[0], pass.objects[count], DR2_LIMIT));
      1: void'(place(pass.tracks[0], pass.objects[count], 250));
      2: void'(place(pass.tracks[0], pass.objects[count], 256));
      default: void'(place(pass.tracks[0], pass.objects[count], 128));
    endcase
    queue(pass);
  end
endfunction

function void check_full_scale();
  int levels[$] = '{PT_MAX, CAND_PT_MAX + 1, CAND_PT_MAX, 1024, 1023, 1};
  foreach (levels[k]) expect_seen($sformatf("charged_pt_%0d", levels[k]));
  expect_seen("alpha_pt_1023");
  expect_seen("alpha_pt_1024");
  expect_seen($sformatf("alpha_pt_%0d", PT_MAX));
  expect_seen("alpha_pt_1");
  expect_seen("pt_max_equal_unlinked");
  expect_seen("pt_max_above_unlinked");
  expect_seen("pt_max_above_linked");
  expect_seen("pt_max_zero_kept");
  expect_seen("fake_in_alpha_window");
  expect_seen("alpha_full_scale", 4);
  expect_seen("alpha_zero");
  expect_seen("alpha_single_small");
  expect_seen("alpha_single_floored");
  expect_seen("linked_full_scale", 2);
endfunction

// each object invalid in turn with tracks on it, then every object invalid
function void plan_invalid_objects();
  for (int round = 0; round < 2; round++) begin
    for (int missing = 0; missing < NUM_OBJECTS; missing++) begin
      wv_pf_pass pass = new_pass("invalid objects", random_spacing());
      int place_of[NUM_OBJECTS];
      foreach (place_of[i]) place_of[i] = (i * 5 + missing + round * 3) % NUM_OBJECTS;
      pass.cfg.r_em2 = DR2_W'(random.range(8, 30));
      pass.cfg.r_had2 = DR2_W'(round == 0 ? random.range(30, 100) : random.range(300, 600));
      pass.cfg.r0_2 = DR2_W'(random.range(100, 800));
      pass.cfg.track_pt_max = PT_W'(random.range(0, 2000));
      for (int i = 0; i < NUM_OBJECTS; i++) begin
        pass.objects[i] =
            make_object(i, 1 + 4 * (place_of[i] % 4), 1 + 4 * (place_of[i] / 4), random_energy(i));
      end
      foreach (pass.tracks[j]) begin
        int object = j < 6 ? missing : random.range(0, NUM_OBJECTS - 1);
        pass.tracks[j] = primary_track(pass, random_pt());
        void'(place_between(pass.tracks[j], pass.objects[object], 0, 8));
      end
      pass.objects[missing].valid = 1'b0;
      queue(pass);
    end
  end

  // a calo input error: every object invalid
  for (int count = 0; count < 6; count++) begin
    wv_pf_pass pass = random_pass("all objects invalid", random_spacing());
    for (int i = 0; i < NUM_OBJECTS; i++) pass.objects[i] = invalid_object(i);
    pass.cfg.track_pt_max = PT_W'(random.range(0, 2000));
    foreach (pass.tracks[j]) begin
      pass.tracks[j] = primary_track(pass, random_pt());
      pass.tracks[j].z0 = z_random(pass);
    end
    queue(pass);
  end
endfunction

function void check_invalid_objects();
  for (int i = 0; i < NUM_OBJECTS; i++) expect_seen($sformatf("invalid_near_%0d", i));
  expect_seen("all_invalid", 6);
  expect_seen("fake");
endfunction

// z0 at DZ_MAX and one past it, no vertex, and quality at QUALITY_MIN
function void plan_vertex();
  for (int count = 0; count < 40; count++) begin
    wv_pf_pass pass = new_pass("vertex", random_spacing());
    int vertex;
    int dz;
    random_objects(pass, 80);
    pass.cfg.r0_2 = DR2_W'(random.range(50, 400));
    pass.cfg.r_had2 = DR2_W'(random.range(20, 200));
    pass.cfg.quality_min = QUALITY_W'(count % 8);
    case (count % 5)
      0: begin
        vertex = Z_MIN;
        dz = random.chance(50) ? DZ_FIELD_MAX : DZ_FIELD_MAX - 1;
      end
      1: begin
        vertex = Z_MAX;
        dz = random.chance(50) ? DZ_FIELD_MAX : DZ_FIELD_MAX - 1;
      end
      2: begin
        vertex = random.range(Z_MIN, Z_MAX);
        dz = 0;
      end
      default: begin
        vertex = random.range(Z_MIN, Z_MAX);
        dz = random.chance(50) ? random.range(0, 64) : random.range(0, DZ_FIELD_MAX);
      end
    endcase
    pass.vertex.valid = count % 7 != 6;
    pass.vertex.z = z_value(vertex);
    pass.cfg.dz_max = DZ_W'(dz);
    foreach (pass.tracks[j]) begin
      int object = random_valid_object(pass);
      int target;
      pass.tracks[j] = primary_track(pass, random_pt());
      if (object >= 0) place_near(pass.tracks[j], pass.objects[object], 8);
      case (j % 6)
        0: target = vertex + dz;
        1: target = vertex - dz;
        2: target = vertex + dz + 1;
        3: target = vertex - dz - 1;
        4: target = vertex < 0 ? Z_MAX : Z_MIN;
        default: target = random.range(Z_MIN, Z_MAX);
      endcase
      if (target >= Z_MIN && target <= Z_MAX) pass.tracks[j].z0 = z_value(target);
      case (j % 5)
        0: pass.tracks[j].quality = QUALITY_W'(int'(pass.cfg.quality_min));
        1: pass.tracks[j].quality = QUALITY_W'(int'(pass.cfg.quality_min) - 1);
        2: begin
          pass.tracks[j].valid   = 1'b0;
          pass.tracks[j].quality = QUALITY_W'(QUALITY_MAX);
        end
        default: pass.tracks[j].quality = QUALITY_W'(random.range(0, QUALITY_MAX));
      endcase
    end
    queue(pass);
  end
endfunction

function void check_vertex();
  expect_seen("dz_equal", 10);
  expect_seen("dz_above", 10);
  expect_seen("dz_extreme_primary");
  expect_seen("dz_extreme_pile_up");
  expect_seen("no_vertex_used");
  expect_seen("no_vertex_pass");
  expect_seen("quality_equal", 10);
  expect_seen("quality_below", 10);
  expect_seen("quality_zero");
  expect_seen("invalid_track_quality");
  expect_seen("pile_up");
  expect_seen("hadron");
endfunction

// the largest G whose electron limit stays below the largest track pT
function int largest_g(int shift);
  int low = 0;
  int high = G_MAX;
  while (low < high) begin
    int middle = (low + high + 1) / 2;
    if (electron_limit(ENERGY_W'(middle), shift) < longint'(PT_MAX)) low = middle;
    else high = middle - 1;
  end
  return low;
endfunction

function void electron_shifts(ref int shifts[$]);
  shifts = '{0, 1, 2, 3, 5, 8, 15, 16, 19, 20, 21, 30, 31};
endfunction

// pT at G + floor(G / 2^ELE_TOL_SHIFT) and one above
function void plan_electron();
  int shifts[$];
  electron_shifts(shifts);
  foreach (shifts[k]) begin
    for (int count = 0; count < 3; count++) begin
      wv_pf_pass pass = new_pass($sformatf("electron shift %0d", shifts[k]), random_spacing());
      int em[3];
      int jet = random.range(0, NUM_JETS - 1);
      pass.cfg.ele_tol_shift = ELE_TOL_W'(shifts[k]);
      pass.cfg.r_em2 = DR2_W'(random.range(4, 20));
      pass.cfg.r_had2 = DR2_W'(random.range(20, 100));
      pass.cfg.dz_max = DZ_W'(random.range(0, 40));
      em[0] = EG_FIRST + count;
      em[1] = EG_FIRST + 3 + count;
      em[2] = NUM_OBJECTS - 1 - count;
      pass.objects[em[0]] = make_object(em[0], 2, 2, random.range(0, largest_g(shifts[k])));
      pass.objects[em[1]] = make_object(em[1], 8, 2, count == 0 ? 0 : largest_g(shifts[k]));
      pass.objects[em[2]] = make_object(em[2], 2, 10, random.range(PT_MAX, G_MAX));
      pass.objects[jet] = make_object(jet, 10, 10, random_energy(jet));
      foreach (pass.tracks[j]) begin
        int target = em[j%3];
        longint limit = electron_limit(pass.objects[target].energy, shifts[k]);
        int pt;
        case (j / 3)
          0: pt = int'(limit);
          1: pt = int'(limit) + 1;
          2: pt = int'(limit) - 1;
          3: pt = random.range(0, PT_MAX);
          default: pt = int'(limit);
        endcase
        if (pt < 0) pt = 0;
        if (pt > PT_MAX) pt = PT_MAX;
        pass.tracks[j] = primary_track(pass, pt);
        if (j == 15) void'(place_between(pass.tracks[j], pass.objects[jet], 0, 4));
        else void'(place_between(pass.tracks[j], pass.objects[target], 0, 4));
        // pile-up at the limit
        if (j == 12 && pass.vertex.valid) begin
          int vertex = signed_z(pass.vertex.z);
          int dz = int'(pass.cfg.dz_max) + 1;
          pass.tracks[j].z0 = z_value(vertex + dz <= Z_MAX ? vertex + dz : vertex - dz);
        end
      end
      queue(pass);
    end
  end
endfunction

function void check_electron();
  int shifts[$];
  electron_shifts(shifts);
  foreach (shifts[k]) begin
    expect_seen($sformatf("electron_equal_%0d", shifts[k]), 3);
    expect_seen($sformatf("electron_above_%0d", shifts[k]), 3);
  end
  expect_seen("pile_up_on_electron");
  expect_seen("electron", 50);
  expect_seen("hadron", 50);
endfunction

// objects of every field different from the previous pass's
function void differing_objects(wv_pf_pass pass, wv_pf_pass previous);
  for (int i = 0; i < NUM_OBJECTS; i++) begin
    object_t older = previous.objects[i];
    object_t object;
    int col = random.range(0, GRID_MAX);
    int row = random.range(0, GRID_MAX);
    int energy = random_energy(i);
    if (col == int'(older.col)) col = (col + 1) % (GRID_MAX + 1);
    if (row == int'(older.row)) row = (row + 1) % (GRID_MAX + 1);
    if (energy == int'(older.energy)) energy = energy ^ 1;
    object = make_object(i, col, row, energy);
    object.valid = ~older.valid;
    pass.objects[i] = object;
  end
endfunction

function wv_pf_pass switched_pass(wv_pf_pass previous, int spacing, bit complement);
  wv_pf_pass pass = new_pass(complement ? "switch complement" : "switch", spacing);
  if (complement) begin
    pass.cfg = ~previous.cfg;
    pass.vertex = ~previous.vertex;
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      pass.objects[i] = ~previous.objects[i];
      if (i >= int'(EG_FIRST)) pass.objects[i].energy[ENERGY_W-1:G_W] = '0;
    end
  end else begin
    pass.cfg = differing_cfg(previous.cfg);
    pass.vertex.valid = ~previous.vertex.valid;
    pass.vertex.z = z_value(random.range(Z_MIN, Z_MAX));
    if (pass.vertex.z == previous.vertex.z) pass.vertex.z = ~pass.vertex.z;
    differing_objects(pass, previous);
  end
  foreach (pass.tracks[j]) begin
    pass.tracks[j] = random_track(pass);
    if (random.chance(70)) pass.tracks[j].quality = QUALITY_W'(QUALITY_MAX);
  end
  return pass;
endfunction

function void plan_switch();
  wv_pf_pass previous = random_pass("switch first", PASS_SPACING);
  random_objects(previous, 50);
  queue(previous);
  for (int count = 0; count < 80; count++) begin
    int spacing = count % 8 == 7 ? random.range(PASS_SPACING + 1, 3 * PASS_SPACING) : PASS_SPACING;
    wv_pf_pass pass = switched_pass(previous, spacing, count % 5 == 2);
    queue(pass);
    previous = pass;
  end
endfunction

function void check_switch();
  expect_seen("switch_back_to_back", 60);
  expect_seen("switch_after_gap", 8);
endfunction

// passes that carry large sums, followed by passes whose first track adds nothing
function wv_pf_pass heavy_pass(string label, int spacing);
  wv_pf_pass pass = new_pass(label, spacing);
  random_objects(pass, 100);
  pass.cfg.r_em2 = DR2_W'(40);
  pass.cfg.r_had2 = DR2_W'(400);
  pass.cfg.r0_2 = DR2_W'(2000);
  pass.cfg.rmin2 = '0;
  pass.vertex.valid = 1'b0;
  foreach (pass.tracks[j]) begin
    int object = random_valid_object(pass);
    pass.tracks[j] = primary_track(pass, random.range(1000, PT_MAX));
    place_near(pass.tracks[j], pass.objects[object], 3);
  end
  return pass;
endfunction

function wv_pf_pass light_pass(string label, int spacing, wv_pf_pass model, int kind);
  wv_pf_pass pass = new_pass(label, spacing);
  for (int i = 0; i < NUM_OBJECTS; i++) pass.objects[i] = model.objects[i];
  pass.cfg = random_cfg();
  pass.vertex = model.vertex;
  foreach (pass.tracks[j]) begin
    pass.tracks[j] = random_track(pass);
  end
  case (kind)
    // nothing at all
    0: foreach (pass.tracks[j]) pass.tracks[j] = unused_track();
    // the first track invalid
    1: pass.tracks[0] = unused_track();
    // the first track below the quality limit
    2: begin
      pass.cfg.quality_min   = QUALITY_W'(QUALITY_MAX);
      pass.tracks[0].quality = QUALITY_W'(QUALITY_MAX - 1);
    end
    // the first track used, far from every object
    3: begin
      pass.tracks[0].valid = 1'b1;
      pass.tracks[0].quality = QUALITY_W'(QUALITY_MAX);
      pass.cfg.r_em2 = '0;
      pass.cfg.r_had2 = '0;
      pass.cfg.r0_2 = '0;
    end
    default: ;
  endcase
  return pass;
endfunction

function void plan_first_loads();
  int offsets[$] = '{0, 1, 2, 3, 5, 8, 12, 15, 16, 17, 18, 20, 21, 22, 23, 30};
  wv_pf_pass heavy;

  // back to back and after gaps, no reset
  for (int count = 0; count < 24; count++) begin
    heavy = heavy_pass("first loads heavy", random_spacing());
    queue(heavy);
    queue(light_pass(
          "first loads light", count % 2 == 0 ? PASS_SPACING : random_spacing(), heavy, count % 5));
  end

  // a reset in the middle of a pass, then a pass on the same objects
  foreach (offsets[k]) begin
    for (int count = 0; count < 2; count++) begin
      heavy = heavy_pass($sformatf("first loads cut at %0d", offsets[k]), random_spacing());
      heavy.reset_offset = offsets[k];
      heavy.reset_cycles = random.range(1, 6);
      queue(heavy);
      queue(light_pass(
            "first loads after reset",
            random.range(
                PASS_SPACING, PASS_SPACING + 8
            ),
            heavy,
            count == 0 ? 1 : random.range(
                0, 4)
            ));
      queue(light_pass("first loads after reset", PASS_SPACING, heavy, 4));
    end
  end
endfunction

function void check_first_loads();
  expect_seen("first_unused_after_sums", 20);
  expect_seen("reset_cut", 20);
  expect_seen("after_reset_cut", 20);
  expect_seen("first_unused_after_cut", 12);
endfunction

// the model's vectors: alpha against double precision and the linked sums exactly
function void alpha_cases(ref string cases[$]);
  cases = '{"zero", "smallest", "full_scale", "terms", "random", "equal_terms", "equal_sweep"};
endfunction

function void plan_alpha_accuracy();
  string cases[$];
  alpha_cases(cases);
  foreach (cases[k]) load_vectors(cases[k]);
endfunction

function void check_alpha_accuracy();
  string cases[$];
  alpha_cases(cases);
  foreach (cases[k]) expect_seen($sformatf("vector_case_%s", cases[k]));
  expect_seen("alpha_full_scale");
  expect_seen("alpha_zero");
  expect_seen("alpha_single_small");
  expect_seen("alpha_single_floored");
  expect_seen("alpha_equal_pt_6_dr2_137", 4);
  expect_seen("alpha_equal_pt_10_dr2_274", 12);
  expect_seen("alpha_equal_pt_31_dr2_2448", 4);
  expect_seen("alpha_equal_terms_small", 1000);
  check_sweep();
  check(alpha_compared > 1000, $sformatf("only %0d alpha values compared", alpha_compared));
  $display("alpha against double precision: %0d values, %0d linked sums", alpha_compared,
           linked_compared);
  $display("largest relative error %0.4f %% (exact alpha of 6.25 or more)", 100.0 * worst_relative);
  $display("largest absolute error %0.6f (exact alpha below 6.25)", worst_absolute);
  $display("largest share of the bound %0.3f, %s", worst_share, worst_where);
endfunction

// every pT from 1 to 64 at every reachable distance, as a sum of 16 equal terms
function void check_sweep();
  bit reachable_distance[int];
  int wanted = 0;
  int met = 0;
  int first_missing_pt = 0;
  int first_missing_distance = 0;

  // offsets of up to 62 quarter towers reach a tower centre from a track in either coordinate
  for (int deta = 0; deta < COORD_MAX; deta++) begin
    for (int dphi = 0; dphi < COORD_MAX; dphi++) begin
      if (deta + dphi > 0) reachable_distance[deta*deta+dphi*dphi] = 1'b1;
    end
  end
  foreach (reachable_distance[distance]) begin
    for (int pt = 1; pt <= SWEEP_PT_MAX; pt++) begin
      wanted++;
      if (sweep_met.exists(pt * (DR2_LIMIT + 1) + distance)) met++;
      else if (first_missing_pt == 0) begin
        first_missing_pt = pt;
        first_missing_distance = distance;
      end
    end
  end
  check(met == wanted, $sformatf(
        "16 equal terms met %0d of %0d pairs of pT and distance, none at pT %0d and distance %0d",
        met,
        wanted,
        first_missing_pt,
        first_missing_distance
        ));
  $display("16 equal terms: %0d of %0d pairs of pT 1 to %0d and %0d reachable distances", met,
           wanted, SWEEP_PT_MAX, reachable_distance.size());
endfunction

function bit plan_test(string name);
  case (name)
    "random": plan_random();
    "distances": plan_distances();
    "ties": plan_ties();
    "full_scale": plan_full_scale();
    "invalid_objects": plan_invalid_objects();
    "vertex": plan_vertex();
    "electron": plan_electron();
    "switch": plan_switch();
    "first_loads": plan_first_loads();
    "alpha_accuracy": plan_alpha_accuracy();
    default: begin
      fail($sformatf("unknown test %s", name));
      return 1'b0;
    end
  endcase
  if (passes.size() == 0) begin
    fail($sformatf("test %s planned no pass", name));
    return 1'b0;
  end
  return 1'b1;
endfunction

function void report_scenarios();
  string line = "scenarios:";
  foreach (seen[what]) begin
    line = {line, $sformatf(" %s %0d", what, seen[what])};
    if (line.len() > 90) begin
      $display("%s", line);
      line = "scenarios:";
    end
  end
  if (line != "scenarios:") $display("%s", line);
endfunction

function void check_test(string name);
  report_scenarios();
  case (name)
    "random": check_random();
    "distances": check_distances();
    "ties": check_ties();
    "full_scale": check_full_scale();
    "invalid_objects": check_invalid_objects();
    "vertex": check_vertex();
    "electron": check_electron();
    "switch": check_switch();
    "first_loads": check_first_loads();
    "alpha_accuracy": check_alpha_accuracy();
    default: ;
  endcase
endfunction
