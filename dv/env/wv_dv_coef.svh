// coefficients and pedestals of every tower, [row][column]
class wv_coef_set;
  int unsigned a_s[ROWS][COLS];
  int unsigned a_c[ROWS][COLS];
  int unsigned b_s[ROWS][COLS];
  int unsigned b_c[ROWS][COLS];
  int unsigned ped_s[ROWS][COLS];
  int unsigned ped_c[ROWS][COLS];

  // bit 0 word A, bit 1 word B, bit 2 pedestals written since reset
  bit [2:0] known[ROWS][COLS];

  function void forget();
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) known[r][col] = '0;
    end
  endfunction

  function void set_tower(int row, int col, int as, int ac, int bs, int bc, int ps, int pc);
    a_s[row][col]   = as & 16'h3FFF;
    a_c[row][col]   = ac & 16'h3FFF;
    b_s[row][col]   = bs & 16'h3FFF;
    b_c[row][col]   = bc & 16'h3FFF;
    ped_s[row][col] = ps & 16'h3FF;
    ped_c[row][col] = pc & 16'h3FF;
    known[row][col] = 3'b111;
  endfunction

  // E = S - ped S and F = min(C - ped C, E), handy for placing exact energies
  function void identity();
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) set_tower(r, col, 8192, 0, 0, 8192, 0, 0);
    end
  endfunction

  function void fill_random(wv_random rng);
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) begin
        set_tower(r, col, rng.range(0, 16383), rng.range(0, 16383), rng.range(0, 16383), rng.range(
                  0, 16383), rng.range(0, 1023), rng.range(0, 1023));
      end
    end
  endfunction

  // a calorimeter-like solution: aS near 1.6, aC near 0.6, bS and bC near the same
  function void fill_physical(wv_random rng);
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) begin
        set_tower(r, col, rng.range(11000, 15000), rng.range(2500, 6500), rng.range(2500, 6500),
                  rng.range(11000, 15000), rng.range(0, 300), rng.range(0, 300));
      end
    end
  endfunction

  function bit [31:0] word_a(int row, int col);
    return {2'b00, 14'(a_c[row][col]), 2'b00, 14'(a_s[row][col])};
  endfunction

  function bit [31:0] word_b(int row, int col);
    return {2'b00, 14'(b_c[row][col]), 2'b00, 14'(b_s[row][col])};
  endfunction

  function bit [31:0] word_pedestal(int row, int col);
    return {6'b0, 10'(ped_c[row][col]), 6'b0, 10'(ped_s[row][col])};
  endfunction

  function wv_coef_set copy();
    wv_coef_set other = new();
    other.a_s   = a_s;
    other.a_c   = a_c;
    other.b_s   = b_s;
    other.b_c   = b_c;
    other.ped_s = ped_s;
    other.ped_c = ped_c;
    other.known = known;
    return other;
  endfunction
endclass

class wv_thresholds;
  int unsigned jet;
  int unsigned eg;
  int unsigned em_cut;
  int unsigned iso;
  int unsigned ht;

  function new();
    jet = JET_THR_RESET;
    eg = EG_THR_RESET;
    em_cut = EM_CUT_RESET;
    iso = ISO_THR_RESET;
    ht = HT_THR_RESET;
  endfunction

  function wv_thresholds copy();
    wv_thresholds other = new();
    other.jet = jet;
    other.eg = eg;
    other.em_cut = em_cut;
    other.iso = iso;
    other.ht = ht;
    return other;
  endfunction
endclass
