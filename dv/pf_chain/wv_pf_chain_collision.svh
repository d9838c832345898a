// one collision: its particles, its tracks and the calorimeter deposits with their truth
class wv_pf_collision;
  int id;
  wv_particle_t particles[$];
  wv_track_t tracks[TRACKS];
  int vertex_z;
  bit vertex_valid;
  bit junk;
  real energy[ROWS][COLS];
  real em_energy[ROWS][COLS];
  real neutral_hard[ROWS][COLS];
  real neutral_pile_up[ROWS][COLS];
  wv_towers towers;

  function new(int id);
    this.id = id;
    foreach (energy[r, col]) begin
      energy[r][col] = 0.0;
      em_energy[r][col] = 0.0;
      neutral_hard[r][col] = 0.0;
      neutral_pile_up[r][col] = 0.0;
    end
    foreach (tracks[j]) begin
      tracks[j].valid = 0;
      tracks[j].pt = 0;
      tracks[j].eta = 0;
      tracks[j].phi = 0;
      tracks[j].z0 = 0;
      tracks[j].quality = 0;
      tracks[j].charge = 0;
      tracks[j].pile_up = 0;
      tracks[j].particle = -1;
    end
    vertex_z = 0;
    vertex_valid = 1;
    junk = 0;
  endfunction

  // ignored bits and the fields of invalid tracks carry noise when junk is set
  function wv_frame track_frame(bit [15:0] tick, wv_random noise);
    wv_frame frame = new();
    for (int j = 0; j < TRACKS; j++) begin
      bit [59:0] payload = junk ? 60'(noise.next64()) : '0;
      if (tracks[j].valid || !junk) begin
        payload[15:0]  = 16'(tracks[j].pt);
        payload[21:16] = 6'(tracks[j].eta);
        payload[27:22] = 6'(tracks[j].phi);
        payload[37:28] = 10'(tracks[j].z0);
        payload[40:38] = 3'(tracks[j].quality);
        payload[41]    = tracks[j].charge;
      end
      payload[42] = tracks[j].valid;
      if (j == 0) begin
        payload[52:43] = 10'(vertex_z);
        payload[53] = vertex_valid;
      end
      frame.data[j] = {4'(j), payload};
      frame.sideband[j] = '0;
    end
    frame.set_tick(tick);
    frame.set_lane_id(4'(TRACK_LANE_ID));
    frame.set_flags('0);
    frame.seal();
    return frame;
  endfunction

  // neutral deposits of the hard scatter and of pile-up in the window of half width half
  function void neutral_in(int row, int col, int half, output real hard, output real pile_up);
    hard = 0.0;
    pile_up = 0.0;
    for (int r = row - half; r <= row + half; r++) begin
      for (int c = col - half; c <= col + half; c++) begin
        if (r < 0 || r >= ROWS || c < 0 || c >= COLS) continue;
        hard += neutral_hard[r][c];
        pile_up += neutral_pile_up[r][c];
      end
    end
  endfunction

  function int hard_tracks();
    int count = 0;
    foreach (tracks[j]) if (tracks[j].valid && !tracks[j].pile_up) count++;
    return count;
  endfunction
endclass

// hard-scatter jets and electrons at the primary vertex, pile-up tracks and neutrals at other z
class wv_pf_generator;
  wv_random rng;
  wv_shower_maker maker;
  int no_vertex_percent;
  bit junk;

  // z0 in the track word's LSB
  localparam real Z_RESOLUTION = 4.0;
  localparam real PILE_UP_Z_SPREAD = 120.0;
  localparam int VERTEX_Z_RANGE = 100;

  // jets and their make-up
  localparam real JET_PT_LOW = 120.0;
  localparam real JET_PT_HIGH = 1200.0;
  localparam real JET_SPREAD = 3.0;
  localparam int JET_APART = 4;
  localparam real ELECTRON_PT_LOW = 60.0;
  localparam real ELECTRON_PT_HIGH = 500.0;
  localparam int ELECTRON_PERCENT = 40;

  // pile-up
  localparam real PILE_UP_PT_MEAN = 10.0;
  localparam real PILE_UP_PT_LOW = 2.0;
  localparam real PILE_UP_PT_HIGH = 300.0;
  localparam real PILE_UP_NEUTRAL_LOW = 25.0;
  localparam real PILE_UP_NEUTRAL_HIGH = 200.0;

  function new(bit [63:0] seed);
    rng   = new(seed);
    maker = new(rng.next64());
    maker.draw_coefficients();
    no_vertex_percent = 0;
    junk = 0;
  endfunction

  function real uniform();
    return real'(rng.next64() >> 11) / 9007199254740992.0;
  endfunction

  function real gaussian();
    real u = 1.0 - uniform();
    return $sqrt(-2.0 * $ln(u)) * $cos(2.0 * 3.141592653589793 * uniform());
  endfunction

  function real log_uniform(real low, real high);
    return low * $pow(high / low, uniform());
  endfunction

  static function int clamp(int value, int low, int high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function int z_near(real centre, real spread);
    return clamp(int'($floor(centre + spread * gaussian() + 0.5)), -512, 511);
  endfunction

  // a share of the energy in the tower hit, the rest in its eight neighbours
  function void deposit(wv_pf_collision collision, wv_particle_t particle);
    bit em = particle.kind == PARTICLE_ELECTRON || particle.kind == PARTICLE_PHOTON;
    bit neutral = particle.kind == PARTICLE_PHOTON || particle.kind == PARTICLE_NEUTRAL_HADRON;
    int row = particle.phi / 4;
    int col = particle.eta / 4;
    real share[3][3];
    real core = em ? 0.75 + 0.2 * uniform() : 0.45 + 0.3 * uniform();
    real sum = 0.0;
    foreach (share[i, k]) begin
      share[i][k] = (i == 1 && k == 1) ? 0.0 : uniform();
      sum += share[i][k];
    end
    foreach (share[i, k]) begin
      share[i][k] = (i == 1 && k == 1) ? core : (1.0 - core) * share[i][k] / sum;
    end
    foreach (share[i, k]) begin
      int  r = row - 1 + i;
      int  c = col - 1 + k;
      real part = particle.pt * share[i][k];
      real fem = em ? 0.92 + 0.08 * uniform() : 0.05 + 0.3 * uniform();
      if (r < 0 || r >= ROWS || c < 0 || c >= COLS) continue;
      collision.energy[r][c] += part;
      collision.em_energy[r][c] += part * fem;
      if (neutral && particle.pile_up) collision.neutral_pile_up[r][c] += part;
      else if (neutral) collision.neutral_hard[r][c] += part;
    end
    collision.particles.push_back(particle);
  endfunction

  function wv_particle_t particle(wv_particle_kind_e kind, bit pile_up, int eta, int phi, real pt);
    wv_particle_t value;
    value.kind = kind;
    value.pile_up = pile_up;
    value.eta = clamp(eta, 0, 63);
    value.phi = clamp(phi, 0, 63);
    value.pt = pt;
    return value;
  endfunction

  function wv_track_t track_of(wv_particle_t particle, int z0, int index);
    wv_track_t track;
    track.valid = 1;
    track.pt = clamp(int'($floor(particle.pt + 0.5)), 1, 65535);
    track.eta = particle.eta;
    track.phi = particle.phi;
    track.z0 = z0;
    track.quality = rng.range(1, 7);
    track.charge = rng.chance(50);
    track.pile_up = particle.pile_up;
    track.particle = index;
    return track;
  endfunction

  // shares of a total, each at least a third of an equal share
  function void split(real total, int count, ref real parts[$]);
    real weights[$];
    real sum = 0.0;
    parts.delete();
    for (int i = 0; i < count; i++) begin
      weights.push_back(0.5 + uniform());
      sum += weights[i];
    end
    foreach (weights[i]) parts.push_back(total * weights[i] / sum);
  endfunction

  function bit apart(int row, int col, int rows[$], int cols[$], int distance);
    foreach (rows[i]) begin
      int dr = row > rows[i] ? row - rows[i] : rows[i] - row;
      int dc = col > cols[i] ? col - cols[i] : cols[i] - col;
      if (dr < distance && dc < distance) return 0;
    end
    return 1;
  endfunction

  function void hard_jet(wv_pf_collision collision, int row, int col, ref wv_track_t found[$]);
    real pt = log_uniform(JET_PT_LOW, JET_PT_HIGH);
    real charged_share = 0.5 + 0.2 * uniform();
    real photon_share = 0.2 + 0.15 * uniform();
    int neutral_count = rng.range(0, 1);
    int photon_count = rng.range(1, 3);
    int charged_count = rng.range(2, 4);
    real eta_axis = 4.0 * col + 1.5 + uniform();
    real phi_axis = 4.0 * row + 1.5 + uniform();
    real parts[$];
    if (neutral_count == 0) photon_share = 1.0 - charged_share;
    split(pt * charged_share, charged_count, parts);
    foreach (parts[i]) begin
      wv_particle_t hadron = particle(
          PARTICLE_CHARGED_HADRON,
          0,
          int'($floor(
              eta_axis + JET_SPREAD * gaussian()
          )),
          int'($floor(
              phi_axis + JET_SPREAD * gaussian()
          )),
          parts[i]
      );
      found.push_back(
          track_of(hadron, z_near(collision.vertex_z, Z_RESOLUTION), collision.particles.size()));
      deposit(collision, hadron);
    end

    // neutral pions give their photons, neutral hadrons the rest of the jet
    split(pt * photon_share, photon_count, parts);
    foreach (parts[i]) begin
      deposit(collision, particle(
              PARTICLE_PHOTON,
              0,
              int'($floor(
                  eta_axis + JET_SPREAD * gaussian()
              )),
              int'($floor(
                  phi_axis + JET_SPREAD * gaussian()
              )),
              parts[i]
              ));
    end
    if (neutral_count > 0) begin
      deposit(collision, particle(
              PARTICLE_NEUTRAL_HADRON,
              0,
              int'($floor(
                  eta_axis + JET_SPREAD * gaussian()
              )),
              int'($floor(
                  phi_axis + JET_SPREAD * gaussian()
              )),
              pt * (1.0 - charged_share - photon_share)
              ));
    end
  endfunction

  function wv_pf_collision draw(int id);
    wv_pf_collision collision = new(id);
    wv_track_t found[$];
    int rows[$];
    int cols[$];
    int jets = rng.range(1, 2);
    int pile_up_tracks;
    int pile_up_neutrals = rng.range(3, 6);
    int slots[TRACKS];

    collision.junk = junk;
    collision.vertex_z = rng.range(-VERTEX_Z_RANGE, VERTEX_Z_RANGE);
    collision.vertex_valid = !rng.chance(no_vertex_percent);

    // hard scatter
    for (int attempt = 0; attempt < 50 && rows.size() < jets; attempt++) begin
      int row = rng.range(4, 11);
      int col = rng.range(4, 11);
      if (!apart(row, col, rows, cols, JET_APART)) continue;
      rows.push_back(row);
      cols.push_back(col);
      hard_jet(collision, row, col, found);
    end
    if (rng.chance(ELECTRON_PERCENT)) begin
      for (int attempt = 0; attempt < 50; attempt++) begin
        int row = rng.range(CORE_FIRST, CORE_LAST);
        int col = rng.range(CORE_FIRST, CORE_LAST);
        wv_particle_t electron;
        if (!apart(row, col, rows, cols, 3)) continue;
        electron = particle(
            PARTICLE_ELECTRON,
            0,
            4 * col + rng.range(
                0, 3
            ),
            4 * row + rng.range(
                0, 3
            ),
            log_uniform(
                ELECTRON_PT_LOW, ELECTRON_PT_HIGH)
        );
        found.push_back(
            track_of(electron, z_near(collision.vertex_z, Z_RESOLUTION), collision.particles.size()
            ));
        deposit(collision, electron);
        break;
      end
    end

    // pile-up tracks over the whole region, halo included, until the frame is nearly full
    pile_up_tracks = TRACKS - found.size() - rng.range(0, 2);
    for (int i = 0; i < pile_up_tracks; i++) begin
      real pt = PILE_UP_PT_LOW - PILE_UP_PT_MEAN * $ln(1.0 - uniform());
      wv_particle_t hadron;
      if (pt > PILE_UP_PT_HIGH) pt = PILE_UP_PT_HIGH;
      hadron = particle(PARTICLE_CHARGED_HADRON, 1, rng.range(0, 63), rng.range(0, 63), pt);
      found.push_back(track_of(hadron, z_near(0.0, PILE_UP_Z_SPREAD), collision.particles.size()));
      deposit(collision, hadron);
    end
    for (int i = 0; i < pile_up_neutrals; i++) begin
      deposit(collision, particle(
              rng.chance(
                  50
              ) ? PARTICLE_PHOTON : PARTICLE_NEUTRAL_HADRON,
              1,
              rng.range(
                  8, 55
              ),
              rng.range(
                  8, 55
              ),
              log_uniform(
                  PILE_UP_NEUTRAL_LOW, PILE_UP_NEUTRAL_HIGH)
              ));
    end

    // tracks in any order, invalid places between them
    foreach (slots[j]) slots[j] = j;
    for (int j = TRACKS - 1; j > 0; j--) begin
      int k = rng.below(j + 1);
      int held = slots[j];
      slots[j] = slots[k];
      slots[k] = held;
    end
    foreach (found[i]) collision.tracks[slots[i]] = found[i];
    collision.towers = towers_of(collision);
    return collision;
  endfunction

  // raw S and C through the maker's tower responses, so that the trigger processor's E is the
  // deposit
  function wv_towers towers_of(wv_pf_collision collision);
    wv_towers result = new();
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) begin
        real e = collision.energy[r][col];
        real f = collision.em_energy[r][col];
        real s = maker.h_s[r][col] * e + (1.0 - maker.h_s[r][col]) * f;
        real c = maker.h_c[r][col] * e + (1.0 - maker.h_c[r][col]) * f;
        int  s_raw = int'($floor(s + 0.5)) + int'(maker.set.ped_s[r][col]);
        int  c_raw = int'($floor(c + 0.5)) + int'(maker.set.ped_c[r][col]);
        result.set(r, col, clamp(s_raw, 0, RAW_MAX - 1), clamp(c_raw, 0, RAW_MAX - 1));
      end
    end
    return result;
  endfunction
endclass
