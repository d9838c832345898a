// the bench's own reading of association, linking, residuals and PUPPI sums, in double precision
// where the specification allows it, used to check the correlator independently of the reference
// model
class wv_pf_expectation;
  wv_object_t objects[OBJECTS];
  bit calo_error;
  bit used[TRACKS];
  bit pv[TRACKS];
  bit fake[TRACKS];
  int link[TRACKS];
  bit [29:0] charged[TRACKS];
  longint linked[OBJECTS];
  real alpha[OBJECTS];
  real residual[OBJECTS];

  static function bit [29:0] candidate(int pt, int eta, int phi, bit [2:0] kind, bit charge);
    int shown = pt > CANDIDATE_PT_MAX ? CANDIDATE_PT_MAX : pt;
    return {charge, kind, 6'(phi), 6'(eta), 14'(shown)};
  endfunction

  static function wv_object_t object_of(bit [63:0] word, int i, bit calo_error);
    wv_object_t object;
    if (i < JETS) begin
      object.energy = word[20:0];
      object.row = word[24:21];
      object.col = word[28:25];
      object.valid = word[30];
    end else begin
      object.energy = word[19:0];
      object.row = word[43:40];
      object.col = word[47:44];
      object.valid = word[50];
    end
    object.valid &= !calo_error;
    object.eta = 4 * object.col + 2;
    object.phi = 4 * object.row + 2;
    return object;
  endfunction

  static function int distance2(wv_track_t track, wv_object_t object);
    return (track.eta - object.eta) ** 2 + (track.phi - object.phi) ** 2;
  endfunction

  // calo_good is the calo frame's outcome at the correlator's receiver; a calo frame with an input
  // error reads no track frame
  function void compute(wv_frame calo, bit calo_good, wv_track_t tracks[TRACKS], bit vertex_valid,
                        int vertex_z, wv_pf_settings settings);
    bit [11:0] flags = calo.flags();
    calo_error = !calo_good || flags[UPSTREAM_ERROR_FLAG];
    for (int i = 0; i < OBJECTS; i++) begin
      objects[i] = object_of(calo.data[i], i, calo_error);
      linked[i]  = 0;
      alpha[i]   = 0.0;
    end

    // association and linking, e/gamma clusters first
    for (int j = 0; j < TRACKS; j++) begin
      wv_track_t track = tracks[j];
      int best = -1;
      int dz = track.z0 - vertex_z;
      used[j] = !calo_error && track.valid && track.quality >= settings.quality_min;
      pv[j]   = used[j] && (!vertex_valid || (dz < 0 ? -dz : dz) <= settings.dz_max);
      for (int i = JETS; i < OBJECTS && used[j]; i++) begin
        int d = distance2(track, objects[i]);
        if (objects[i].valid && d <= settings.r_em2 && (best < 0 || d < distance2(
                track, objects[best]
            )))
          best = i;
      end
      for (int i = 0; i < JETS && used[j] && best < JETS; i++) begin
        int d = distance2(track, objects[i]);
        if (objects[i].valid && d <= settings.r_had2 && (best < 0 || d < distance2(
                track, objects[best]
            )))
          best = i;
      end
      link[j] = best;
      fake[j] = used[j] && best < 0 && track.pt > settings.track_pt_max;
      if (best >= 0) linked[best] += track.pt;
      charged[j] = '0;
      if (used[j] && !fake[j]) begin
        bit [2:0] kind = TYPE_CHARGED_HADRON;
        if (!pv[j]) kind = TYPE_PILE_UP;
        else if (best >= JETS && longint'(track.pt) <= objects[best].energy +
                 (objects[best].energy >> settings.ele_tol_shift))
          kind = TYPE_ELECTRON;
        charged[j] = candidate(track.pt, track.eta, track.phi, kind, track.charge);
      end
    end

    // exact PUPPI sums
    for (int i = 0; i < OBJECTS; i++) begin
      if (!objects[i].valid) continue;
      for (int j = 0; j < TRACKS; j++) begin
        int  d = distance2(tracks[j], objects[i]);
        real p = tracks[j].pt > PUPPI_PT_MAX ? PUPPI_PT_MAX : tracks[j].pt;
        if (!pv[j] || fake[j] || d < 1 || d < settings.rmin2 || d > settings.r0_2) continue;
        alpha[i] += p * p * 256.0 / real'(d);
      end
    end

    // residuals
    for (int i = 0; i < OBJECTS; i++) begin
      real r = real'(objects[i].energy) - real'(linked[i]);
      if (i < JETS) begin
        for (int m = JETS; m < OBJECTS; m++) begin
          int dr = objects[m].row - objects[i].row;
          int dc = objects[m].col - objects[i].col;
          if (!objects[m].valid || dr > 2 || dr < -2 || dc > 2 || dc < -2) continue;
          r -= real'(objects[m].energy > linked[m] ? objects[m].energy : linked[m]);
        end
      end
      residual[i] = r > 0.0 ? r : 0.0;
    end
  endfunction

  static function int code(real alpha);
    longint unsigned value = longint'($floor(alpha));
    int q = 0;
    if (value < 8) return int'(value);
    for (int b = 0; b < 64; b++) if (value[b]) q = b;
    return 8 * (q - 2) + int'((value >> (q - 3)) % 8);
  endfunction

  static function int weight(bit puppi_en, int code, int zero, int slope);
    int w;
    if (!puppi_en) return WEIGHT_ONE;
    w = code > zero ? (code - zero) * slope / 16 : 0;
    return w > WEIGHT_ONE ? WEIGHT_ONE : w;
  endfunction

  // the neutral candidate of object i: whether it can be empty, and the range of its weighted pT
  // when it is not; the range is one value unless the weight is uncertain
  function void neutral(int i, wv_pf_settings settings, bit puppi_en, output bit [2:0] kind,
                        output bit may_be_empty, output int low, output int high);
    bit jet = i < JETS;
    int minimum = jet ? settings.neutral_pt_min : settings.photon_pt_min;
    int zero = jet ? settings.alpha_zero_neutral : settings.alpha_zero_photon;
    int slope = jet ? settings.slope_neutral : settings.slope_photon;
    real slack = alpha[i] * ALPHA_TOLERANCE > ALPHA_SLACK ? alpha[i] * ALPHA_TOLERANCE : ALPHA_SLACK;
    real lowest = alpha[i] - slack;
    real highest = alpha[i] + slack;
    longint r = longint'(residual[i]);
    kind = jet ? TYPE_NEUTRAL_HADRON : TYPE_PHOTON;
    may_be_empty = 1;
    low = 1;
    high = 0;
    if (!objects[i].valid || residual[i] < real'(minimum)) return;
    if (lowest < 0.0) lowest = 0.0;
    low = int'(r * weight(puppi_en, code(lowest), zero, slope) / WEIGHT_ONE);
    high = int'(r * weight(puppi_en, code(highest), zero, slope) / WEIGHT_ONE);
    may_be_empty = low < settings.out_pt_min;
    if (low < settings.out_pt_min) low = settings.out_pt_min;
  endfunction
endclass
