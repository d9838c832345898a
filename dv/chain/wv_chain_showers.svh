typedef struct {
  int row;
  int col;
  bit eg;
} wv_shower_t;

// e/gamma and hadronic showers seen through per-tower responses hS and hC, drawn as the trainer
// draws them
class wv_shower_maker;
  wv_random rng;
  real h_s[ROWS][COLS];
  real h_c[ROWS][COLS];
  wv_coef_set set;

  function new(bit [63:0] seed);
    rng = new(seed);
  endfunction

  function real uniform();
    return real'(rng.next64() >> 11) / 9007199254740992.0;
  endfunction

  static function int program_coefficient(real value);
    return int'(value * 8192.0);
  endfunction

  // coefficients programmed as the nearest 14-bit values of the exact solution
  function void draw_coefficients();
    set = new();
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) begin
        real low;
        real det;
        h_c[r][col] = 0.02 + 0.38 * uniform();
        low = (1.0 + h_c[r][col]) / 2.0;
        if (2.0 * h_c[r][col] > low) low = 2.0 * h_c[r][col];
        low += 0.02;
        h_s[r][col] = low + (0.99 - low) * uniform();
        det = h_s[r][col] - h_c[r][col];
        set.set_tower(r, col, program_coefficient((1.0 - h_c[r][col]) / det), program_coefficient(
                      (1.0 - h_s[r][col]) / det), program_coefficient(h_c[r][col] / det),
                      program_coefficient(h_s[r][col] / det), rng.range(0, 1023), rng.range(0, 1023
                      ));
      end
    end
  endfunction

  // towers at their pedestals
  function wv_towers quiet();
    wv_towers towers = new();
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) towers.set(r, col, set.ped_s[r][col], set.ped_c[r][col]);
    end
    return towers;
  endfunction

  // centres one at a time among the core places far enough from those placed
  function void place(ref wv_shower_t showers[$]);
    for (int attempt = 0; attempt < 100; attempt++) begin
      showers.delete();
      for (int i = 0; i < SHOWERS_PER_TICK; i++) begin
        wv_shower_t free[$];
        for (int r = CORE_FIRST; r <= CORE_LAST; r++) begin
          for (int col = CORE_FIRST; col <= CORE_LAST; col++) begin
            bit apart = 1;
            foreach (showers[j]) begin
              int dr = r > showers[j].row ? r - showers[j].row : showers[j].row - r;
              int dc = col > showers[j].col ? col - showers[j].col : showers[j].col - col;
              if (dr < SHOWER_SPACING && dc < SHOWER_SPACING) apart = 0;
            end
            if (apart) begin
              wv_shower_t place;
              place.row = r;
              place.col = col;
              place.eg  = 0;
              free.push_back(place);
            end
          end
        end
        if (free.size() == 0) break;
        showers.push_back(free[rng.below(free.size())]);
      end
      if (showers.size() == SHOWERS_PER_TICK) return;
    end
    check(0, "no shower placement found");
  endfunction

  function void add_shower(wv_shower_t shower, ref real energy[ROWS][COLS],
                           ref real em_energy[ROWS][COLS]);
    real total = ENERGY_LOW * $pow(2.0, ENERGY_OCTAVES * uniform());
    real share[5][5];
    real fem[5][5];
    real sum = 0.0;
    foreach (share[i, j]) begin
      share[i][j] = 0.0;
      fem[i][j]   = 0.0;
    end
    if (shower.eg) begin
      real core = 0.70 + 0.25 * uniform();
      for (int i = 1; i <= 3; i++) begin
        for (int j = 1; j <= 3; j++) begin
          if (i == 2 && j == 2) continue;
          share[i][j] = uniform();
          sum += share[i][j];
        end
      end
      for (int i = 1; i <= 3; i++) begin
        for (int j = 1; j <= 3; j++) begin
          share[i][j] = (1.0 - core) * share[i][j] / sum;
          fem[i][j]   = 0.5 + 0.5 * uniform();
        end
      end
      share[2][2] = core;
      fem[2][2]   = 0.85 + 0.15 * uniform();
    end else begin
      real width = 0.7 + 0.8 * uniform();
      real level = 0.05 + 0.55 * uniform();
      foreach (share[i, j]) begin
        real distance = real'((i - 2) * (i - 2) + (j - 2) * (j - 2));
        share[i][j] = $exp(-distance / (2.0 * width * width)) * (0.4 + 1.2 * uniform());
        sum += share[i][j];
        fem[i][j] = level + 0.3 * (uniform() - 0.5);
        if (fem[i][j] < 0.0) fem[i][j] = 0.0;
        if (fem[i][j] > 1.0) fem[i][j] = 1.0;
      end
      foreach (share[i, j]) share[i][j] /= sum;

      // a leading neutral pion puts an electromagnetic core in the centre
      if (uniform() < 0.3) begin
        share[2][2] += 1.0 + uniform();
        fem[2][2] = 0.8 + 0.2 * uniform();
        sum = 0.0;
        foreach (share[i, j]) sum += share[i][j];
        foreach (share[i, j]) share[i][j] /= sum;
      end
    end
    foreach (share[i, j]) begin
      energy[shower.row-2+i][shower.col-2+j] += total * share[i][j];
      em_energy[shower.row-2+i][shower.col-2+j] += total * share[i][j] * fem[i][j];
    end
  endfunction

  // raw S and C of one tick holding the given showers, noise free
  function wv_towers towers(wv_shower_t showers[$]);
    wv_towers result = new();
    real energy[ROWS][COLS];
    real em_energy[ROWS][COLS];
    foreach (energy[r, col]) begin
      energy[r][col] = 0.0;
      em_energy[r][col] = 0.0;
    end
    foreach (showers[i]) add_shower(showers[i], energy, em_energy);
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) begin
        real s = h_s[r][col] * energy[r][col] + (1.0 - h_s[r][col]) * em_energy[r][col];
        real c = h_c[r][col] * energy[r][col] + (1.0 - h_c[r][col]) * em_energy[r][col];
        result.set(r, col, int'($floor(s + 0.5)) + int'(set.ped_s[r][col]), int'($floor(c + 0.5
                   )) + int'(set.ped_c[r][col]));
      end
    end
    return result;
  endfunction

  // one tick of showers, each e/gamma or hadronic with equal chance
  function wv_towers tick(ref wv_shower_t showers[$]);
    place(showers);
    foreach (showers[i]) showers[i].eg = rng.chance(50);
    return towers(showers);
  endfunction
endclass
