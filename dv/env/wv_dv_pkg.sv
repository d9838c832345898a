package wv_dv_pkg;

  typedef class wv_header;
  typedef class wv_slot;

  // block constants
  localparam int LANES = 8;
  localparam int ROWS = 16;
  localparam int COLS = 16;
  localparam int WORDS = 16;
  localparam int LATENCY = 22;
  localparam int CORE_FIRST = 3;
  localparam int CORE_LAST = 12;
  localparam int CENTRE_FIRST = 2;
  localparam int CENTRE_LAST = 13;
  localparam int LIST_LENGTH = 8;
  localparam int RAW_MAX = 32767;
  localparam int E_MAX = 65535;
  localparam bit [31:0] CRC_POLYNOMIAL = 32'h04C1_1DB7;
  localparam bit [31:0] CRC_START = 32'hFFFF_FFFF;
  localparam bit [31:0] ID_VALUE = 32'h5756_0100;
  localparam int TX_LANE_ID_RESET = 8;
  localparam int JET_THR_RESET = 1024;
  localparam int EG_THR_RESET = 512;
  localparam int EM_CUT_RESET = 192;
  localparam int ISO_THR_RESET = 256;
  localparam int HT_THR_RESET = 1024;

  // cycle offsets from t_T
  localparam int COMMIT_LAST_WRITE = 2;
  localparam int THRESHOLD_LAST_WRITE = 7;
  localparam int ROW0_READ = -13;

  // the first tick read is the first whose word 0 is due on the read-point lane in cycle f + 24 or later, where
  // f is the cycle of word 15 of the first good frame
  localparam int COLLECT_END = 24;

  // no cycle is fixed for a lane counter event, so it is taken at t_T + 3
  localparam int LANE_EVENT_DELAY = 3;

  localparam int APB_WAIT_LIMIT = 400;

  // transfer outcome as far as the model can tell
  localparam int UNKNOWN = -1;

  // check bookkeeping
  int unsigned check_count;
  int unsigned error_count;

  function automatic void check(bit ok, string what);
    check_count++;
    if (!ok) begin
      error_count++;
      $error("%s", what);
    end
  endfunction

  function automatic void note(string what);
    $display("[%0t] %s", $time, what);
  endfunction

  // splitmix64, identical under every simulator for one seed
  class wv_random;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed;
    endfunction

    function bit [63:0] next64();
      bit [63:0] z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(next64() % 64'(limit));
    endfunction

    function int range(int low, int high);
      return low + int'(below($unsigned(high - low + 1)));
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // one lane or output frame
  class wv_frame;
    bit [63:0] data[WORDS];
    bit [3:0] sideband[WORDS];

    function bit [31:0] compute_crc();
      bit [31:0] crc = CRC_START;
      for (int w = 0; w < WORDS; w++) begin
        bit [67:0] block;
        block = {data[w], (w < 8) ? sideband[w] : 4'h0};
        for (int i = 67; i >= 0; i--) begin
          bit feedback;
          feedback = crc[31] ^ block[i];
          crc = {crc[30:0], 1'b0};
          if (feedback) crc = crc ^ CRC_POLYNOMIAL;
        end
      end
      return crc;
    endfunction

    function void set_tick(bit [15:0] value);
      for (int i = 0; i < 4; i++) sideband[i] = value[15-4*i-:4];
    endfunction

    function bit [15:0] tick();
      return {sideband[0], sideband[1], sideband[2], sideband[3]};
    endfunction

    function void set_lane_id(bit [3:0] value);
      sideband[4] = value;
    endfunction

    function bit [3:0] lane_id();
      return sideband[4];
    endfunction

    function void set_flags(bit [11:0] value);
      for (int i = 0; i < 3; i++) sideband[5+i] = value[11-4*i-:4];
    endfunction

    function bit [11:0] flags();
      return {sideband[5], sideband[6], sideband[7]};
    endfunction

    function void seal();
      bit [31:0] crc;
      crc = compute_crc();
      for (int i = 0; i < 8; i++) sideband[8+i] = crc[31-4*i-:4];
    endfunction

    function bit [31:0] crc_field();
      bit [31:0] value;
      for (int i = 0; i < 8; i++) value[31-4*i-:4] = sideband[8+i];
      return value;
    endfunction

    function bit crc_ok();
      return crc_field() == compute_crc();
    endfunction

    function bit [3:0] word_index(int w);
      return data[w][63:60];
    endfunction

    function bit [59:0] payload(int w);
      return data[w][59:0];
    endfunction

    function wv_frame copy();
      wv_frame other = new();
      other.data = data;
      other.sideband = sideband;
      return other;
    endfunction
  endclass

  // raw S and C of the 256 towers of one tick, [row][column]
  class wv_towers;
    bit [14:0] s[ROWS][COLS];
    bit [14:0] c[ROWS][COLS];

    function void clear();
      for (int r = 0; r < ROWS; r++) begin
        for (int col = 0; col < COLS; col++) begin
          s[r][col] = '0;
          c[r][col] = '0;
        end
      end
    endfunction

    function void set(int row, int col, int s_raw, int c_raw);
      s[row][col] = 15'(s_raw);
      c[row][col] = 15'(c_raw);
    endfunction

    // every tower drawn from [low, high] for S and C
    function void fill_random(wv_random rng, int low, int high);
      for (int r = 0; r < ROWS; r++) begin
        for (int col = 0; col < COLS; col++) begin
          s[r][col] = 15'(rng.range(low, high));
          c[r][col] = 15'(rng.range(low, high));
        end
      end
    endfunction

    // mostly quiet towers with a few deposits, some of them saturated
    function void fill_sparse(wv_random rng, int quiet, int deposits, int high);
      for (int r = 0; r < ROWS; r++) begin
        for (int col = 0; col < COLS; col++) begin
          s[r][col] = 15'(rng.range(0, quiet));
          c[r][col] = 15'(rng.range(0, quiet));
        end
      end
      for (int i = 0; i < deposits; i++) begin
        int r = rng.range(0, ROWS - 1);
        int col = rng.range(0, COLS - 1);
        s[r][col] = 15'(rng.range(0, high));
        c[r][col] = 15'(rng.range(0, high));
        if (rng.chance(3)) s[r][col] = 15'(RAW_MAX);
        if (rng.chance(3)) c[r][col] = 15'(RAW_MAX);
      end
    endfunction

    function wv_towers copy();
      wv_towers other = new();
      other.s = s;
      other.c = c;
      return other;
    endfunction
  endclass

  // the frame that input lane k sends for one tick
  function automatic wv_frame lane_frame(int lane, wv_towers towers, bit [15:0] tick,
                                         bit [11:0] flags);
    wv_frame frame = new();
    for (int r = 0; r < ROWS; r++) begin
      frame.data[r] = {
        4'(r),
        towers.c[r][2*lane+1],
        towers.s[r][2*lane+1],
        towers.c[r][2*lane],
        towers.s[r][2*lane]
      };
    end
    foreach (frame.sideband[w]) frame.sideband[w] = '0;
    frame.set_tick(tick);
    frame.set_lane_id(4'(lane));
    frame.set_flags(flags);
    frame.seal();
    return frame;
  endfunction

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
          set_tower(r, col, rng.range(0, 16383), rng.range(0, 16383), rng.range(0, 16383),
                    rng.range(0, 16383), rng.range(0, 1023), rng.range(0, 1023));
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

  typedef struct {
    int unsigned value;
    int row;
    int col;
    bit sat;
    bit iso;
    int unsigned f3;
  } wv_candidate_t;

  // header and summary fields of one output frame
  typedef struct {
    bit [15:0] tick;
    bit [3:0] lane_id;
    bit [7:0] lane_fail;
    bit [7:0] out_of_sync;
    bit [7:0] epoch;
    bit configured;
    bit adopted;
    bit stretched;
  } wv_frame_info_t;

  function automatic bit candidate_before(wv_candidate_t a, wv_candidate_t b);
    if (a.value != b.value) return a.value > b.value;
    if (a.row != b.row) return a.row < b.row;
    return a.col < b.col;
  endfunction

  // transaction-level model of one tick
  class wv_tick_result;
    int unsigned e[ROWS][COLS];
    int unsigned f[ROWS][COLS];
    bit sat[ROWS][COLS];
    int unsigned j[ROWS][COLS];
    int unsigned g[ROWS][COLS];
    int unsigned f3[ROWS][COLS];
    bit j_sat[ROWS][COLS];
    bit g_sat[ROWS][COLS];
    wv_candidate_t jets[$];
    wv_candidate_t clusters[$];
    longint unsigned region_et;
    longint unsigned em_et;
    longint unsigned ht;
    wv_frame frame;

    static function void solve_tower(int unsigned s_raw, int unsigned c_raw, int unsigned a_s,
                                     int unsigned a_c, int unsigned b_s, int unsigned b_c,
                                     int unsigned ped_s, int unsigned ped_c,
                                     output int unsigned e_out, output int unsigned f_out);
      longint s = longint'(s_raw) - longint'(ped_s);
      longint c = longint'(c_raw) - longint'(ped_c);
      longint e = longint'(a_s) * s - longint'(a_c) * c;
      longint f = longint'(b_c) * c - longint'(b_s) * s;
      longint e_round = (e + 4096) >>> 13;
      longint f_round = (f + 4096) >>> 13;
      if (e_round < 0) e_round = 0;
      if (e_round > E_MAX) e_round = E_MAX;
      if (f_round < 0) f_round = 0;
      if (f_round > e_round) f_round = e_round;
      e_out = 32'(e_round);
      f_out = 32'(f_round);
    endfunction

    // set null means no commit since reset
    function void solve_towers(wv_towers towers, wv_coef_set set, bit [7:0] lane_fail);
      for (int r = 0; r < ROWS; r++) begin
        for (int col = 0; col < COLS; col++) begin
          e[r][col]   = 0;
          f[r][col]   = 0;
          sat[r][col] = 0;
          if (set != null && !lane_fail[col/2]) begin
            if (set.known[r][col] != 3'b111) begin
              check(0, $sformatf(
                    "model: tower (%0d, %0d) used with coefficients not written since reset", r, col
                    ));
            end
            solve_tower(towers.s[r][col], towers.c[r][col], set.a_s[r][col], set.a_c[r][col],
                        set.b_s[r][col], set.b_c[r][col], set.ped_s[r][col], set.ped_c[r][col],
                        e[r][col], f[r][col]);
            sat[r][col] = (towers.s[r][col] == 15'(RAW_MAX)) || (towers.c[r][col] == 15'(RAW_MAX));
          end
        end
      end
    endfunction

    function void windows();
      for (int r = 0; r < ROWS; r++) begin
        for (int col = 0; col < COLS; col++) begin
          j[r][col] = 0;
          g[r][col] = 0;
          f3[r][col] = 0;
          j_sat[r][col] = 0;
          g_sat[r][col] = 0;
        end
      end
      for (int r = CENTRE_FIRST; r <= CENTRE_LAST; r++) begin
        for (int col = CENTRE_FIRST; col <= CENTRE_LAST; col++) begin
          for (int dr = -2; dr <= 2; dr++) begin
            for (int dc = -2; dc <= 2; dc++) begin
              j[r][col] += e[r+dr][col+dc];
              j_sat[r][col] |= sat[r+dr][col+dc];
              if (dr >= -1 && dr <= 1 && dc >= -1 && dc <= 1) begin
                g[r][col] += e[r+dr][col+dc];
                f3[r][col] += f[r+dr][col+dc];
                g_sat[r][col] |= sat[r+dr][col+dc];
              end
            end
          end
        end
      end
    endfunction

    // greater than the earlier neighbours, at least equal to the later ones
    function bit local_max(bit use_g, int r, int col);
      int unsigned v = use_g ? g[r][col] : j[r][col];
      for (int dr = -1; dr <= 1; dr++) begin
        for (int dc = -1; dc <= 1; dc++) begin
          int unsigned other;
          bit earlier;
          if (dr == 0 && dc == 0) continue;
          other   = use_g ? g[r+dr][col+dc] : j[r+dr][col+dc];
          earlier = (dr < 0) || (dr == 0 && dc < 0);
          if (earlier && !(v > other)) return 0;
          if (!earlier && !(v >= other)) return 0;
        end
      end
      return 1;
    endfunction

    static function void sort_candidates(ref wv_candidate_t list[$]);
      for (int i = 1; i < list.size(); i++) begin
        wv_candidate_t item = list[i];
        int k = i - 1;
        while (k >= 0 && candidate_before(
            item, list[k]
        )) begin
          list[k+1] = list[k];
          k--;
        end
        list[k+1] = item;
      end
    endfunction

    function void candidates(wv_thresholds thr);
      jets.delete();
      clusters.delete();
      ht = 0;
      for (int r = CORE_FIRST; r <= CORE_LAST; r++) begin
        for (int col = CORE_FIRST; col <= CORE_LAST; col++) begin
          if (j[r][col] >= thr.jet && local_max(0, r, col)) begin
            wv_candidate_t jet;
            jet.value = j[r][col];
            jet.row = r;
            jet.col = col;
            jet.sat = j_sat[r][col];
            jet.iso = 0;
            jet.f3 = 0;
            jets.push_back(jet);
            if (j[r][col] >= thr.ht) ht += j[r][col];
          end
          if (g[r][col] >= thr.eg && local_max(
                  1, r, col
              ) && 256 * longint'(f3[r][col]) >= longint'(thr.em_cut) * longint'(g[r][col])) begin
            wv_candidate_t cluster;
            cluster.value = g[r][col];
            cluster.row = r;
            cluster.col = col;
            cluster.sat = g_sat[r][col];
            cluster.iso = longint'(j[r][col]) - longint'(g[r][col]) <= longint'(thr.iso);
            cluster.f3 = f3[r][col];
            clusters.push_back(cluster);
          end
        end
      end
      sort_candidates(jets);
      sort_candidates(clusters);
      region_et = 0;
      em_et = 0;
      for (int r = CORE_FIRST; r <= CORE_LAST; r++) begin
        for (int col = CORE_FIRST; col <= CORE_LAST; col++) begin
          region_et += e[r][col];
          em_et += f[r][col];
        end
      end
    endfunction

    function void build_frame(wv_frame_info_t info, bit eg_enable);
      bit [27:0] summary[LIST_LENGTH];
      frame = new();
      foreach (summary[k]) summary[k] = '0;
      summary[0] = 28'(region_et & 64'h7F_FFFF);
      summary[1] = 28'(em_et & 64'h7F_FFFF);
      summary[2] = 28'(ht & 64'h3FF_FFFF);
      summary[3] = {
        1'b0,
        info.stretched,
        info.adopted,
        info.configured,
        info.epoch,
        info.out_of_sync,
        info.lane_fail
      };
      for (int k = 0; k < LIST_LENGTH; k++) begin
        bit [59:0] payload = '0;
        payload[59:32] = summary[k];
        if (k < jets.size()) begin
          payload[20:0] = 21'(jets[k].value);
          payload[24:21] = 4'(jets[k].row);
          payload[28:25] = 4'(jets[k].col);
          payload[29] = jets[k].sat;
          payload[30] = 1'b1;
        end
        frame.data[k] = {4'(k), payload};
      end
      for (int k = 0; k < LIST_LENGTH; k++) begin
        bit [59:0] payload = '0;
        if (eg_enable && k < clusters.size()) begin
          payload[19:0] = 20'(clusters[k].value);
          payload[39:20] = 20'(clusters[k].f3);
          payload[43:40] = 4'(clusters[k].row);
          payload[47:44] = 4'(clusters[k].col);
          payload[48] = clusters[k].sat;
          payload[49] = clusters[k].iso;
          payload[50] = 1'b1;
        end
        frame.data[8+k] = {4'(8 + k), payload};
      end
      foreach (frame.sideband[w]) frame.sideband[w] = '0;
      frame.set_tick(info.tick);
      frame.set_lane_id(info.lane_id);
      frame.set_flags({8'h00, !info.configured, info.stretched, info.adopted, info.lane_fail != 0});
      frame.seal();
    endfunction

    // the whole tick: towers, windows, candidates, sums and the output frame
    static function wv_tick_result compute(wv_towers towers, wv_coef_set set, wv_thresholds thr,
                                           wv_frame_info_t info, bit eg_enable);
      wv_tick_result result = new();
      result.solve_towers(towers, info.configured ? set : null, info.lane_fail);
      result.windows();
      result.candidates(thr);
      result.build_frame(info, eg_enable);
      return result;
    endfunction
  endclass

  // field by field comparison of an output frame with the model
  function automatic void compare_frames(wv_frame expected, wv_frame actual, string label);
    for (int k = 0; k < 8; k++) begin
      bit [63:0] e = expected.data[k];
      bit [63:0] a = actual.data[k];
      check(a[63:60] == e[63:60], $sformatf(
            "%s word %0d: word index %0d, expected %0d", label, k, a[63:60], e[63:60]));
      check(a[30] == e[30], $sformatf("%s jet %0d: valid %0d, expected %0d", label, k, a[30], e[30]
            ));
      check(a[20:0] == e[20:0], $sformatf(
            "%s jet %0d: J %0d, expected %0d", label, k, a[20:0], e[20:0]));
      check(a[24:21] == e[24:21], $sformatf(
            "%s jet %0d: row %0d, expected %0d", label, k, a[24:21], e[24:21]));
      check(a[28:25] == e[28:25], $sformatf(
            "%s jet %0d: column %0d, expected %0d", label, k, a[28:25], e[28:25]));
      check(a[29] == e[29], $sformatf(
            "%s jet %0d: saturation %0d, expected %0d", label, k, a[29], e[29]));
      check(a[31] == 1'b0, $sformatf("%s jet %0d: bit 31 set", label, k));
    end
    check(actual.data[0][54:32] == expected.data[0][54:32], $sformatf(
          "%s: region E_T %0d, expected %0d", label, actual.data[0][54:32], expected.data[0][54:32]
          ));
    check(actual.data[1][54:32] == expected.data[1][54:32], $sformatf(
          "%s: electromagnetic E_T %0d, expected %0d",
          label,
          actual.data[1][54:32],
          expected.data[1][54:32]
          ));
    check(actual.data[2][57:32] == expected.data[2][57:32], $sformatf(
          "%s: H_T %0d, expected %0d", label, actual.data[2][57:32], expected.data[2][57:32]));
    check(actual.data[3][39:32] == expected.data[3][39:32], $sformatf(
          "%s: lane-fail mask %02h, expected %02h",
          label,
          actual.data[3][39:32],
          expected.data[3][39:32]
          ));
    check(actual.data[3][47:40] == expected.data[3][47:40], $sformatf(
          "%s: out-of-sync mask %02h, expected %02h",
          label,
          actual.data[3][47:40],
          expected.data[3][47:40]
          ));
    check(actual.data[3][55:48] == expected.data[3][55:48], $sformatf(
          "%s: epoch %0d, expected %0d", label, actual.data[3][55:48], expected.data[3][55:48]));
    check(actual.data[3][56] == expected.data[3][56], $sformatf(
          "%s: configured %0d, expected %0d", label, actual.data[3][56], expected.data[3][56]));
    check(actual.data[3][57] == expected.data[3][57], $sformatf(
          "%s: adopted %0d, expected %0d", label, actual.data[3][57], expected.data[3][57]));
    check(actual.data[3][58] == expected.data[3][58], $sformatf(
          "%s: stretched %0d, expected %0d", label, actual.data[3][58], expected.data[3][58]));
    for (int k = 8; k < 16; k++) begin
      bit [63:0] e = expected.data[k];
      bit [63:0] a = actual.data[k];
      check(a[63:60] == e[63:60], $sformatf(
            "%s word %0d: word index %0d, expected %0d", label, k, a[63:60], e[63:60]));
      check(a[50] == e[50], $sformatf(
            "%s e/g %0d: valid %0d, expected %0d", label, k - 8, a[50], e[50]));
      check(a[19:0] == e[19:0], $sformatf(
            "%s e/g %0d: G %0d, expected %0d", label, k - 8, a[19:0], e[19:0]));
      check(a[39:20] == e[39:20], $sformatf(
            "%s e/g %0d: F3 %0d, expected %0d", label, k - 8, a[39:20], e[39:20]));
      check(a[43:40] == e[43:40], $sformatf(
            "%s e/g %0d: row %0d, expected %0d", label, k - 8, a[43:40], e[43:40]));
      check(a[47:44] == e[47:44], $sformatf(
            "%s e/g %0d: column %0d, expected %0d", label, k - 8, a[47:44], e[47:44]));
      check(a[48] == e[48], $sformatf(
            "%s e/g %0d: saturation %0d, expected %0d", label, k - 8, a[48], e[48]));
      check(a[49] == e[49], $sformatf(
            "%s e/g %0d: isolated %0d, expected %0d", label, k - 8, a[49], e[49]));
    end
    check(actual.tick() == expected.tick(), $sformatf(
          "%s: tick number %0d, expected %0d", label, actual.tick(), expected.tick()));
    check(actual.lane_id() == expected.lane_id(), $sformatf(
          "%s: lane ID %0d, expected %0d", label, actual.lane_id(), expected.lane_id()));
    check(actual.flags() == expected.flags(), $sformatf(
          "%s: flags %03h, expected %03h", label, actual.flags(), expected.flags()));
    for (int w = 0; w < WORDS; w++) begin
      check(actual.data[w] == expected.data[w], $sformatf(
            "%s word %0d: %016h, expected %016h", label, w, actual.data[w], expected.data[w]));
    end
  endfunction

  // register header reader

  // one C expression over integer literals, parameters and other macros
  class wv_expression;
    string tokens[$];
    int position;
    string names[$];
    longint values[$];
    wv_header header;
    bit failed;

    function new(wv_header header, string text, string names[$], longint values[$]);
      this.header = header;
      this.names  = names;
      this.values = values;
      tokenize(text);
      position = 0;
      failed   = 0;
    endfunction

    static function bit is_digit(byte ch);
      return ch >= "0" && ch <= "9";
    endfunction

    static function bit is_word(byte ch);
      return is_digit(ch) || (ch >= "a" && ch <= "z") || (ch >= "A" && ch <= "Z") || ch == "_";
    endfunction

    function void tokenize(string text);
      int i = 0;
      while (i < text.len()) begin
        byte ch = text.getc(i);
        if (ch == " " || ch == "\t" || ch == 8'd13 || ch == 8'd10) begin
          i++;
        end else if (is_word(ch)) begin
          int k = i;
          while (k < text.len() && is_word(text.getc(k))) k++;
          tokens.push_back(text.substr(i, k - 1));
          i = k;
        end else if ((ch == "<" || ch == ">") && i + 1 < text.len() && text.getc(i + 1) == ch) begin
          tokens.push_back(text.substr(i, i + 1));
          i += 2;
        end else begin
          tokens.push_back(text.substr(i, i));
          i++;
        end
      end
    endfunction

    function string peek();
      return position < tokens.size() ? tokens[position] : "";
    endfunction

    function string take();
      string token = peek();
      position++;
      return token;
    endfunction

    function void expect_token(string token);
      if (take() != token) failed = 1;
    endfunction

    static function bit is_type(string word);
      return word == "uint32_t" || word == "uint16_t" || word == "uint8_t" || word == "int32_t" ||
          word == "unsigned" || word == "int" || word == "long" || word == "uintptr_t" ||
          word == "size_t";
    endfunction

    function longint literal(string token);
      string  digits = token;
      longint value = 0;
      while (digits.len() > 1 && (digits.getc(
          digits.len() - 1
      ) == "u" || digits.getc(
          digits.len() - 1
      ) == "U" || digits.getc(
          digits.len() - 1
      ) == "l" || digits.getc(
          digits.len() - 1
      ) == "L")) begin
        digits = digits.substr(0, digits.len() - 2);
      end
      if (digits.len() > 2 && (digits.substr(0, 1) == "0x" || digits.substr(0, 1) == "0X")) begin
        digits = digits.substr(2, digits.len() - 1);
        for (int i = 0; i < digits.len(); i++) begin
          byte ch = digits.getc(i);
          int  nibble;
          if (ch >= "0" && ch <= "9") nibble = ch - "0";
          else if (ch >= "a" && ch <= "f") nibble = ch - "a" + 10;
          else if (ch >= "A" && ch <= "F") nibble = ch - "A" + 10;
          else begin
            failed = 1;
            nibble = 0;
          end
          value = value * 16 + nibble;
        end
      end else begin
        bit octal = digits.len() > 1 && digits.getc(0) == "0";
        for (int i = 0; i < digits.len(); i++) begin
          byte ch = digits.getc(i);
          if (!is_digit(ch)) failed = 1;
          value = value * (octal ? 8 : 10) + (ch - "0");
        end
      end
      return value;
    endfunction

    function longint primary();
      string token = take();
      if (token == "(") begin
        longint value;
        if (is_type(peek())) begin
          while (is_type(peek())) void'(take());
          expect_token(")");
          return unary();
        end
        value = expr_or();
        expect_token(")");
        return value;
      end
      if (token.len() > 0 && is_digit(token.getc(0))) return literal(token);
      if (token.len() > 0 && is_word(token.getc(0))) begin
        longint arguments[$];
        foreach (names[i]) if (names[i] == token) return values[i];
        if (peek() == "(") begin
          void'(take());
          if (peek() != ")") begin
            arguments.push_back(expr_or());
            while (peek() == ",") begin
              void'(take());
              arguments.push_back(expr_or());
            end
          end
          expect_token(")");
        end
        return header.evaluate(token, arguments);
      end
      failed = 1;
      return 0;
    endfunction

    function longint unary();
      if (peek() == "-") begin
        void'(take());
        return -unary();
      end
      if (peek() == "+") begin
        void'(take());
        return unary();
      end
      if (peek() == "~") begin
        void'(take());
        return ~unary();
      end
      return primary();
    endfunction

    function longint product();
      longint value = unary();
      while (peek() == "*" || peek() == "/" || peek() == "%") begin
        string  operator = take();
        longint other = unary();
        if (operator == "*") value = value * other;
        else if (other == 0) failed = 1;
        else if (operator == "/") value = value / other;
        else value = value % other;
      end
      return value;
    endfunction

    function longint sum();
      longint value = product();
      while (peek() == "+" || peek() == "-") begin
        string  operator = take();
        longint other = product();
        value = operator == "+" ? value + other : value - other;
      end
      return value;
    endfunction

    function longint shift();
      longint value = sum();
      while (peek() == "<<" || peek() == ">>") begin
        string  operator = take();
        longint other = sum();
        value = operator == "<<" ? value << other : value >> other;
      end
      return value;
    endfunction

    function longint expr_and();
      longint value = shift();
      while (peek() == "&") begin
        void'(take());
        value = value & shift();
      end
      return value;
    endfunction

    function longint expr_xor();
      longint value = expr_and();
      while (peek() == "^") begin
        void'(take());
        value = value ^ expr_and();
      end
      return value;
    endfunction

    function longint expr_or();
      longint value = expr_xor();
      while (peek() == "|") begin
        void'(take());
        value = value | expr_xor();
      end
      return value;
    endfunction

    function longint evaluate(output bit ok);
      longint value = expr_or();
      ok = !failed && position == tokens.size();
      return value;
    endfunction
  endclass

  // register addresses as the C header gives them
  class wv_header;
    string bodies[string];
    string parameters[string];
    bit function_like[string];
    string path;
    int depth;

    function bit load(string file_path);
      int fd;
      string line;
      string text;
      bit in_comment = 0;
      path = file_path;
      fd   = $fopen(file_path, "r");
      if (fd == 0) begin
        check(0, $sformatf("register header %s cannot be opened", file_path));
        return 0;
      end
      while ($fgets(
          line, fd
      )) begin
        string clean = "";
        int i = 0;
        while (i < line.len()) begin
          if (in_comment) begin
            if (i + 1 < line.len() && line.substr(i, i + 1) == "*/") begin
              in_comment = 0;
              i += 2;
            end else i++;
          end else if (i + 1 < line.len() && line.substr(i, i + 1) == "/*") begin
            in_comment = 1;
            i += 2;
          end else if (i + 1 < line.len() && line.substr(i, i + 1) == "//") begin
            break;
          end else begin
            byte ch = line.getc(i);
            if (ch != 8'd10 && ch != 8'd13) clean = {clean, line.substr(i, i)};
            i++;
          end
        end
        text = {text, clean};
        if (text.len() > 0 && text.getc(text.len() - 1) == "\\") begin
          text = {text.substr(0, text.len() - 2), " "};
          continue;
        end
        add_line(text);
        text = "";
      end
      $fclose(fd);
      return 1;
    endfunction

    function void add_line(string text);
      int i = 0;
      int k;
      string name;
      while (i < text.len() && (text.getc(i) == " " || text.getc(i) == "\t")) i++;
      if (i + 7 > text.len() || text.substr(i, i + 6) != "#define") return;
      i += 7;
      while (i < text.len() && (text.getc(i) == " " || text.getc(i) == "\t")) i++;
      k = i;
      while (k < text.len() && wv_expression::is_word(text.getc(k))) k++;
      if (k == i) return;
      name = text.substr(i, k - 1);
      if (k < text.len() && text.getc(k) == "(") begin
        int close = k;
        while (close < text.len() && text.getc(close) != ")") close++;
        parameters[name] = text.substr(k + 1, close - 1);
        function_like[name] = 1;
        bodies[name] = close + 1 < text.len() ? text.substr(close + 1, text.len() - 1) : "";
      end else begin
        function_like[name] = 0;
        bodies[name] = k < text.len() ? text.substr(k, text.len() - 1) : "";
      end
    endfunction

    function bit has(string name);
      return bodies.exists(name);
    endfunction

    function longint evaluate(string name, longint arguments[$]);
      string names[$];
      wv_expression expression;
      longint value;
      bit ok;
      if (!bodies.exists(name)) begin
        check(0, $sformatf("register header %s has no macro %s", path, name));
        return 0;
      end
      if (function_like[name]) begin
        string list = parameters[name];
        int start = 0;
        for (int i = 0; i <= list.len(); i++) begin
          if (i == list.len() || list.getc(i) == ",") begin
            string item = "";
            for (int k = start; k < i; k++) begin
              if (list.getc(k) != " " && list.getc(k) != "\t") item = {item, list.substr(k, k)};
            end
            if (item.len() > 0) names.push_back(item);
            start = i + 1;
          end
        end
      end
      if (names.size() != arguments.size()) begin
        check(0, $sformatf(
              "register header: %s takes %0d arguments, %0d given",
              name,
              names.size(),
              arguments.size()
              ));
        return 0;
      end
      depth++;
      if (depth > 16) begin
        check(0, $sformatf("register header: %s expands too deeply", name));
        depth--;
        return 0;
      end
      expression = new(this, bodies[name], names, arguments);
      value = expression.evaluate(ok);
      depth--;
      if (!ok) check(0, $sformatf("register header: cannot evaluate %s = %s", name, bodies[name]));
      return value;
    endfunction

    function bit [15:0] address(string name, int first = -1, int second = -1);
      longint arguments[$];
      longint value;
      if (first >= 0) arguments.push_back(first);
      if (second >= 0) arguments.push_back(second);
      value = evaluate({"WV_", name}, arguments);
      return 16'(value);
    endfunction
  endclass

  // register map, kept apart from the C header
  function automatic int spec_address(string name, int first = 0, int second = 0);
    case (name)
      "ID": return 'h0000;
      "BUILD": return 'h0004;
      "CTRL": return 'h0008;
      "STATUS": return 'h000C;
      "TX_LANE_ID": return 'h0010;
      "JET_THR": return 'h0020;
      "EG_THR": return 'h0024;
      "EM_CUT": return 'h0028;
      "ISO_THR": return 'h002C;
      "HT_THR": return 'h0030;
      "FRAMES_SENT": return 'h0040;
      "ADOPTIONS": return 'h0044;
      "STRETCHES": return 'h0048;
      "SPY_CTRL": return 'h0050;
      "CRC_ERR": return 'h0100 + 16 * first;
      "FRAMING_ERR": return 'h0104 + 16 * first;
      "SLIP": return 'h0108 + 16 * first;
      "SKEW_ERR": return 'h010C + 16 * first;
      "COEF_A": return 'h1000 + 256 * second + 16 * first;
      "COEF_B": return 'h1004 + 256 * second + 16 * first;
      "PEDESTAL": return 'h1008 + 256 * second + 16 * first;
      "SPY_LO": return 'h2000 + 16 * first;
      "SPY_HI": return 'h2004 + 16 * first;
      "SPY_SB": return 'h2008 + 16 * first;
      default: return -1;
    endcase
  endfunction

  // stimulus and expectations

  // what one input lane does wrong in one tick; -1 means no change
  class wv_lane_fault;
    int flip_word = -1;
    int flip_bit = -1;
    int lane_id = -1;
    int index_word = -1;
    int index_value = -1;
    int tick_offset = 0;
    bit dead = 0;
    int delay = 0;
    int gap_word = -1;
    int gap_cycles = 0;

    // a bit error after the CRC: bits 0 to 63 of the data word, 64 to 67 of the sideband nibble
    static function wv_lane_fault bit_error(int word, int bit_position);
      wv_lane_fault fault = new();
      fault.flip_word = word;
      fault.flip_bit  = bit_position;
      return fault;
    endfunction

    function bit crc_error();
      return flip_word >= 0 && flip_bit >= 0;
    endfunction

    function bit framing_error();
      return lane_id >= 0 || index_word >= 0;
    endfunction

    function bit timing_fault();
      return dead || delay != 0 || (gap_word >= 0 && gap_cycles > 0);
    endfunction
  endclass

  // one tick of input, queued by a test
  class wv_stim;
    wv_towers towers;
    wv_lane_fault fault[LANES];
    bit [11:0] flags;
    bit tick_given;
    bit [15:0] tick;
    int delay;
    int stretch;
    wv_slot slot;

    function new(wv_towers towers = null);
      this.towers = towers;
      flags = '0;
      tick_given = 0;
      delay = 0;
      stretch = 0;
    endfunction
  endclass

  // one tick as the aligner reads it, and the frame it must produce
  class wv_slot;
    int index;
    bit [15:0] tick;
    longint t_cycle;
    int stretch;
    wv_towers towers;
    bit [7:0] lane_fail;
    bit [7:0] out_of_sync;
    bit adopted;
    bit stretched;
    bit optional;
    bit [7:0] crc_event;
    bit [7:0] framing_event;
    bit [7:0] slip_event;
    bit [7:0] skew_event;
    longint word0[LANES];
    longint word15[LANES];
    bit received;
    bit dropped;
    longint arrival;
    wv_tick_result expected;
    wv_frame actual;

    function bit has_events();
      return (crc_event | framing_event | slip_event | skew_event) != 0 || adopted || stretched;
    endfunction
  endclass

  class wv_commit;
    longint cycle;
    longint copy = UNKNOWN;
    wv_coef_set set;
  endclass

  class wv_threshold_change;
    longint cycle;
    wv_thresholds value;
  endclass

  class wv_value_change;
    longint cycle;
    int unsigned value;
  endclass

  // reference model: software-visible state, expected frames and counters

  class wv_model;
    bit eg_enable;
    bit spy_enable;
    wv_coef_set staging;
    wv_commit commits[$];
    wv_threshold_change threshold_changes[$];
    wv_value_change lane_id_changes[$];
    wv_value_change lane_enable_changes[$];
    longint realigns[$];
    longint clears[$];
    longint reset_cycle;
    bit spy_armed;
    wv_slot slots[$];
    wv_slot done[$];
    longint frame_starts[$];
    int frames_checked;
    longint latency_low;
    longint latency_high;
    longint period_low;
    longint period_high;
    longint previous_arrival;
    bit idle_since_reset;

    function new(bit eg_enable, bit spy_enable);
      this.eg_enable = eg_enable;
      this.spy_enable = spy_enable;
      staging = new();
      staging.forget();
      reset(0);
    endfunction

    // reset of the block: registers, counters, epoch and pending frames
    function void reset(longint cycle);
      wv_threshold_change initial_thresholds = new();
      wv_value_change initial_lane_id = new();
      wv_value_change initial_enables = new();
      reset_cycle = cycle;
      commits.delete();
      initial_thresholds.cycle = cycle;
      initial_thresholds.value = new();
      threshold_changes.delete();
      threshold_changes.push_back(initial_thresholds);
      initial_lane_id.cycle = cycle;
      initial_lane_id.value = TX_LANE_ID_RESET;
      lane_id_changes.delete();
      lane_id_changes.push_back(initial_lane_id);
      initial_enables.cycle = cycle;
      initial_enables.value = 8'hFF;
      lane_enable_changes.delete();
      lane_enable_changes.push_back(initial_enables);
      realigns.delete();
      clears.delete();
      spy_armed = 0;
      staging.forget();
      foreach (slots[i]) slots[i].dropped = 1;
      slots.delete();
      idle_since_reset = 1;
      previous_arrival = 0;
    endfunction

    function void add_slot(wv_slot slot);
      slots.push_back(slot);
      done.push_back(slot);
    endfunction

    // the latest value of a changing register whose write completed by the given cycle
    function int unsigned value_at(wv_value_change changes[$], longint cycle);
      int unsigned value = changes[0].value;
      foreach (changes[i]) if (changes[i].cycle <= cycle) value = changes[i].value;
      return value;
    endfunction

    function bit [7:0] lane_enable_at(longint cycle);
      return 8'(value_at(lane_enable_changes, cycle));
    endfunction

    function wv_thresholds thresholds_for(wv_slot slot);
      wv_thresholds value = threshold_changes[0].value;
      foreach (threshold_changes[i]) begin
        if (threshold_changes[i].cycle <= slot.t_cycle + THRESHOLD_LAST_WRITE) begin
          value = threshold_changes[i].value;
        end
      end
      return value;
    endfunction

    // tick T uses every commit requested by t_(T-1) + 2
    function void set_for(wv_slot slot, output wv_coef_set set, output bit [7:0] epoch,
                          output bit configured);
      longint last = slot.t_cycle - 16 - slot.stretch + COMMIT_LAST_WRITE;
      int count = 0;
      set = null;
      foreach (commits[i]) begin
        if (commits[i].cycle <= last) begin
          count++;
          set = commits[i].set;
        end
      end
      epoch = 8'(count);
      configured = count > 0;
    endfunction

    function wv_tick_result expect_slot(wv_slot slot);
      wv_frame_info_t info;
      wv_coef_set set;
      info.tick = slot.tick;
      info.lane_id = 4'(value_at(lane_id_changes, slot.t_cycle + LATENCY - 2));
      info.lane_fail = slot.lane_fail;
      info.out_of_sync = slot.out_of_sync;
      info.adopted = slot.adopted;
      info.stretched = slot.stretched;
      set_for(slot, set, info.epoch, info.configured);
      return wv_tick_result::compute(slot.towers, set, thresholds_for(slot), info, eg_enable);
    endfunction

    // a complete output frame whose word 0 was on the pins in the given cycle
    function void frame_received(wv_frame frame, longint arrival);
      wv_slot slot;
      string  label;
      while (slots.size() > 0 && slots[0].optional && slots[0].t_cycle + LATENCY < arrival - 8) begin
        slots[0].dropped = 1;
        void'(slots.pop_front());
      end
      while (slots.size() > 0 && !slots[0].optional && slots[0].t_cycle + LATENCY < arrival - 8) begin
        check(0, $sformatf(
              "no frame for tick %0d, due in cycle %0d", slots[0].tick, slots[0].t_cycle + LATENCY
              ));
        slots[0].dropped = 1;
        void'(slots.pop_front());
      end
      if (slots.size() == 0) begin
        check(0, $sformatf(
              "unexpected output frame, tick %0d, word 0 in cycle %0d", frame.tick(), arrival));
        return;
      end
      slot = slots.pop_front();
      if (slot.optional)
        note($sformatf("start-up: tick %0d read, word 0 in cycle %0d", slot.tick, slot.t_cycle - 15
             ));
      slot.received = 1;
      slot.arrival = arrival;
      slot.actual = frame;
      label = $sformatf("frame of tick %0d (cycle %0d)", slot.tick, arrival);
      check(arrival == slot.t_cycle + LATENCY, $sformatf(
            "%s: latency %0d cycles, expected %0d (t_T = %0d)",
            label,
            arrival - slot.t_cycle,
            LATENCY,
            slot.t_cycle
            ));
      if (frames_checked == 0 || arrival - slot.t_cycle < latency_low)
        latency_low = arrival - slot.t_cycle;
      if (frames_checked == 0 || arrival - slot.t_cycle > latency_high)
        latency_high = arrival - slot.t_cycle;
      if (previous_arrival > 0 && !slot.stretched) begin
        if (period_low == 0 || arrival - previous_arrival < period_low)
          period_low = arrival - previous_arrival;
        if (arrival - previous_arrival > period_high) period_high = arrival - previous_arrival;
      end
      previous_arrival = arrival;
      slot.expected = expect_slot(slot);
      compare_frames(slot.expected.frame, frame, label);
      frames_checked++;
    endfunction

    // expected response and write effects by address
    function int expected_slverr(bit [15:0] addr, bit write);
      if (addr[1:0] != 0) return 1;
      case (addr)
        'h0000, 'h0004, 'h0008, 'h000C, 'h0010, 'h0020, 'h0024, 'h0028, 'h002C, 'h0030, 'h0040, 'h0044,
        'h0048:
        return 0;
        'h0050: return spy_enable ? 0 : 1;
        default: ;
      endcase
      if (addr >= 'h0100 && addr < 'h0180) return 0;
      if (addr >= 'h1000 && addr < 'h2000) return addr[3:2] == 2'b11 ? 1 : 0;
      if (addr >= 'h2000 && addr < 'h2800) begin
        if (addr[3:2] == 2'b11 || !spy_enable) return 1;
        if (write || !spy_armed) return 0;
        return UNKNOWN;
      end
      return 1;
    endfunction

    function bit [31:0] masked_threshold(bit [15:0] addr, bit [31:0] value);
      case (addr)
        'h0020, 'h002C, 'h0030: return value & 32'h1F_FFFF;
        'h0024: return value & 32'hF_FFFF;
        default: return value & 32'hFF;
      endcase
    endfunction

    // value a read returns, when the model knows it
    function bit expected_read(bit [15:0] addr, output bit [31:0] value);
      wv_thresholds thr = threshold_changes[threshold_changes.size()-1].value;
      int row = addr[7:4];
      int col = addr[11:8];
      value = '0;
      if (expected_slverr(addr, 0) == 1) return 1;
      case (addr)
        'h0000: value = ID_VALUE;
        'h0004: value = {16'h0000, 8'(LATENCY), 6'b0, spy_enable, eg_enable};
        'h0008: value = {24'h0, 8'(value_at(lane_enable_changes, 64'h7FFF_FFFF_FFFF_FFFF))};
        'h0010: value = {28'h0, 4'(value_at(lane_id_changes, 64'h7FFF_FFFF_FFFF_FFFF))};
        'h0020: value = thr.jet;
        'h0024: value = thr.eg;
        'h0028: value = thr.em_cut;
        'h002C: value = thr.iso;
        'h0030: value = thr.ht;
        default: begin
          if (addr >= 'h1000 && addr < 'h2000) begin
            case (addr[3:2])
              2'd0: begin
                value = staging.word_a(row, col);
                return staging.known[row][col][0];
              end
              2'd1: begin
                value = staging.word_b(row, col);
                return staging.known[row][col][1];
              end
              default: begin
                value = staging.word_pedestal(row, col);
                return staging.known[row][col][2];
              end
            endcase
          end
          return 0;
        end
      endcase
      return 1;
    endfunction

    function void write_effect(bit [15:0] addr, bit [31:0] data, longint cycle);
      int row = addr[7:4];
      int col = addr[11:8];
      case (addr)
        'h0008: begin
          wv_value_change enables = new();
          enables.cycle = cycle;
          enables.value = data[7:0];
          lane_enable_changes.push_back(enables);
          if (data[8]) realigns.push_back(cycle);
          if (data[9]) begin
            wv_commit commit = new();
            commit.cycle = cycle;
            commit.set   = staging.copy();
            if (idle_since_reset) commit.copy = cycle + 1;
            commits.push_back(commit);
          end
          if (data[10]) clears.push_back(cycle);
        end
        'h0010: begin
          wv_value_change lane_id = new();
          lane_id.cycle = cycle;
          lane_id.value = data[3:0];
          lane_id_changes.push_back(lane_id);
        end
        'h0020, 'h0024, 'h0028, 'h002C, 'h0030: begin
          wv_threshold_change change = new();
          change.cycle = cycle;
          change.value = threshold_changes[threshold_changes.size()-1].value.copy();
          case (addr)
            'h0020:  change.value.jet = masked_threshold(addr, data);
            'h0024:  change.value.eg = masked_threshold(addr, data);
            'h0028:  change.value.em_cut = masked_threshold(addr, data);
            'h002C:  change.value.iso = masked_threshold(addr, data);
            default: change.value.ht = masked_threshold(addr, data);
          endcase
          threshold_changes.push_back(change);
        end
        'h0050: if (data[8]) spy_armed = 1;
        default: begin
          if (addr >= 'h1000 && addr < 'h2000) begin
            case (addr[3:2])
              2'd0: begin
                staging.a_s[row][col] = data[13:0];
                staging.a_c[row][col] = data[29:16];
                staging.known[row][col][0] = 1;
              end
              2'd1: begin
                staging.b_s[row][col] = data[13:0];
                staging.b_c[row][col] = data[29:16];
                staging.known[row][col][1] = 1;
              end
              2'd2: begin
                staging.ped_s[row][col] = data[9:0];
                staging.ped_c[row][col] = data[25:16];
                staging.known[row][col][2] = 1;
              end
              default: ;
            endcase
          end
        end
      endcase
    endfunction

    // slots read for certain, in order
    function bit certain(wv_slot slot);
      return !slot.dropped && (!slot.optional || slot.received);
    endfunction

    // cycle of the staging to active copy of a commit requested in cycle w, or UNKNOWN
    function longint copy_cycle(longint w);
      int first = -1;
      if (idle_since_reset) return w + 1;
      for (int i = done.size() - 1; i >= 0; i--) begin
        if (done[i].t_cycle < reset_cycle || done[i].t_cycle + COMMIT_LAST_WRITE < w) break;
        first = i;
      end
      if (first < 1) return UNKNOWN;
      if (!certain(done[first]) || !certain(done[first-1])) return UNKNOWN;
      if (done[first-1].t_cycle < reset_cycle || done[first-1].t_cycle + ROW0_READ > w)
        return UNKNOWN;
      return done[first].t_cycle + 3;
    endfunction

    function longint copy_of(wv_commit commit);
      if (commit.copy == UNKNOWN) commit.copy = copy_cycle(commit.cycle);
      return commit.copy;
    endfunction

    // the cycle in which a held staging or commit write completes, or UNKNOWN
    function longint release_cycle(longint access);
      longint copy;
      if (commits.size() == 0) return access;
      if (commits[commits.size()-1].cycle >= access) return access;
      copy = copy_of(commits[commits.size()-1]);
      if (copy == UNKNOWN) return UNKNOWN;
      return access <= copy ? copy : access;
    endfunction

    // number of copies made by the end of the given cycle, or UNKNOWN
    function int epoch_at(longint cycle);
      int count = 0;
      foreach (commits[i]) begin
        longint copy = copy_of(commits[i]);
        if (copy == UNKNOWN) return UNKNOWN;
        if (copy <= cycle) count++;
      end
      return count;
    endfunction

    function bit pending_at(longint cycle, output bit known);
      known = 1;
      foreach (commits[i]) begin
        longint copy = copy_of(commits[i]);
        if (copy == UNKNOWN) begin
          known = 0;
          return 0;
        end
        if (cycle > commits[i].cycle && cycle <= copy) return 1;
      end
      return 0;
    endfunction

    function longint last_clear(longint limit);
      longint value = reset_cycle;
      foreach (clears[i]) if (clears[i] <= limit && clears[i] > value) value = clears[i];
      return value;
    endfunction

    // value of a counter read with its setup in cycle s; ambiguous when an event is too close
    function int unsigned counter_value(string name, int lane, longint s, output bit ambiguous);
      longint cleared = last_clear(s - 1);
      int unsigned count = 0;
      ambiguous = 0;
      if (name == "FRAMES_SENT") begin
        foreach (frame_starts[i]) begin
          longint event_cycle = frame_starts[i];
          if (event_cycle < reset_cycle) continue;
          if (event_cycle >= s - 2 && event_cycle <= s + 1) ambiguous = 1;
          foreach (clears[k])
          if (clears[k] >= event_cycle - 1 && clears[k] <= event_cycle + 1) ambiguous = 1;
          if (event_cycle >= cleared && event_cycle <= s - 1) count++;
        end
        return count;
      end
      foreach (done[i]) begin
        wv_slot slot = done[i];
        longint event_cycle = slot.t_cycle + LANE_EVENT_DELAY;
        bit counted;
        if (slot.dropped && !slot.received) continue;
        if (slot.t_cycle < reset_cycle) continue;
        case (name)
          "CRC_ERR": counted = slot.crc_event[lane];
          "FRAMING_ERR": counted = slot.framing_event[lane];
          "SLIP": counted = slot.slip_event[lane];
          "SKEW_ERR": counted = slot.skew_event[lane];
          "ADOPTIONS": counted = slot.adopted;
          "STRETCHES": counted = slot.stretched;
          default: counted = 0;
        endcase
        if (!counted) continue;
        if (slot.optional && !slot.received) ambiguous = 1;
        if (event_cycle >= s - 6 && event_cycle <= s + 2) ambiguous = 1;
        foreach (clears[k])
        if (clears[k] >= event_cycle - 4 && clears[k] <= event_cycle + 4) ambiguous = 1;
        if (event_cycle >= cleared && event_cycle <= s - 1) count++;
      end
      return count > 65535 ? 65535 : count;
    endfunction
  endclass

  // bus functional models

  // one input lane: a schedule of words, one per cycle
  typedef struct {
    longint cycle;
    bit [63:0] data;
    bit [3:0] sideband;
  } wv_lane_word_t;

  class wv_lane_tx;
    int lane;
    wv_lane_word_t words[$];
    longint tail;

    function new(int lane);
      this.lane = lane;
      tail = 0;
    endfunction

    // a word no earlier than the given cycle and after every word already scheduled
    function longint push_word(longint cycle, bit [63:0] data, bit [3:0] sideband);
      wv_lane_word_t word;
      word.cycle = cycle > tail ? cycle : tail;
      word.data = data;
      word.sideband = sideband;
      words.push_back(word);
      tail = word.cycle + 1;
      return word.cycle;
    endfunction

    // a frame from the given cycle, with an optional gap after one word
    function void push_frame(wv_frame frame, longint cycle, int gap_word, int gap_cycles,
                             output longint first, output longint last);
      longint next = cycle;
      for (int w = 0; w < WORDS; w++) begin
        longint placed = push_word(next, frame.data[w], frame.sideband[w]);
        if (w == 0) first = placed;
        last = placed;
        next = placed + 1 + ((w == gap_word) ? gap_cycles : 0);
      end
    endfunction

    function void flush(longint now);
      words.delete();
      tail = now + 1;
    endfunction

    function bit idle();
      return words.size() == 0;
    endfunction

    function void word_at(longint now, output bit valid, output bit [63:0] data,
                          output bit [3:0] sideband);
      valid = 0;
      data = '0;
      sideband = '0;
      while (words.size() > 0 && words[0].cycle < now) begin
        check(0, $sformatf("lane %0d: word for cycle %0d scheduled too late", lane, words[0].cycle
              ));
        void'(words.pop_front());
      end
      if (words.size() > 0 && words[0].cycle == now) begin
        wv_lane_word_t word = words.pop_front();
        valid = 1;
        data = word.data;
        sideband = word.sideband;
      end
      if (tail < now + 1) tail = now + 1;
    endfunction
  endclass

  // the global trigger: framing and CRC of every output frame, then the model's comparison
  class wv_gt_rx;
    virtual wv_dv_if vif;
    wv_model model;
    wv_frame frame;
    int word;
    longint start;
    int frames;

    function new(virtual wv_dv_if vif, wv_model model);
      this.vif = vif;
      this.model = model;
      word = -1;
    endfunction

    function void abort();
      word = -1;
    endfunction

    function void sample (longint now);
      if (vif.rst_n !== 1'b1) begin
        word = -1;
        return;
      end
      if (vif.tx_valid === 1'b1) begin
        bit [3:0] index = vif.tx_data[63:60];
        if (word < 0) begin
          if (index != 0) begin
            check(0, $sformatf("tx word with index %0d outside a frame in cycle %0d", index, now));
            return;
          end
          frame = new();
          word  = 0;
          start = now;
          model.frame_starts.push_back(now);
        end else begin
          check(index == 4'(word), $sformatf(
                "tx word %0d of the frame from cycle %0d has index %0d", word, start, index));
        end
        check(!$isunknown(vif.tx_data) && !$isunknown(vif.tx_sideband), $sformatf(
              "tx word %0d in cycle %0d is not fully known", word, now));
        frame.data[word] = vif.tx_data;
        frame.sideband[word] = vif.tx_sideband;
        word++;
        if (word == WORDS) begin
          word = -1;
          frames++;
          check(frame.crc_ok(), $sformatf(
                "output frame from cycle %0d: CRC %08h, computed %08h",
                start,
                frame.crc_field(),
                frame.compute_crc()
                ));
          model.frame_received(frame, start);
        end
      end else if (vif.tx_valid !== 1'b0) begin
        check(0, $sformatf("tx_valid unknown in cycle %0d", now));
      end else if (word >= 0) begin
        check(0, $sformatf("tx_valid low after %0d words of the frame from cycle %0d", word, start
              ));
        word = -1;
      end
    endfunction
  endclass

  typedef struct {
    bit [31:0] rdata;
    bit slverr;
    int waits;
    longint setup;
    longint done;
  } wv_apb_result_t;

  function automatic string transfer_kind(bit write);
    if (write) return "write";
    return "read";
  endfunction

  // APB requester; every task starts and ends at a falling clock edge
  class wv_apb_host;
    virtual wv_dv_if vif;
    wv_model model;
    wv_random noise;
    int idle_before;
    bit check_responses;
    bit in_reset_window;

    function new(virtual wv_dv_if vif, wv_model model);
      this.vif = vif;
      this.model = model;
      noise = new(64'h5EED_AB1E);
      idle_before = 0;
      check_responses = 1;
    endfunction

    function void park();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
    endfunction

    task transfer(bit write, bit [15:0] addr, bit [31:0] wdata, output wv_apb_result_t result);
      longint access;
      int expected_slverr;
      longint release_at;
      bit [31:0] expected_data;
      repeat (idle_before) begin
        vif.psel = 0;
        vif.penable = 0;
        @(negedge vif.clk);
      end
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : 32'(noise.next64());
      result.setup = vif.cycle;
      @(negedge vif.clk);
      vif.penable = 1;
      access = vif.cycle;
      result.waits = 0;
      while (vif.pready !== 1'b1) begin
        result.waits++;
        if (result.waits > APB_WAIT_LIMIT) begin
          check(
              0, $sformatf(
              "APB %s of %04h: no pready after %0d cycles", transfer_kind(write), addr, result.waits
              ));
          break;
        end
        @(negedge vif.clk);
      end
      result.done   = vif.cycle;
      result.rdata  = vif.prdata;
      result.slverr = vif.pslverr;
      if (check_responses && !in_reset_window) begin
        expected_slverr = model.expected_slverr(addr, write);
        if (expected_slverr != UNKNOWN) begin
          check(result.slverr == expected_slverr[0], $sformatf(
                "APB %s of %04h: pslverr %0d, expected %0d",
                transfer_kind(
                    write
                ),
                addr,
                result.slverr,
                expected_slverr
                ));
        end
        if (write && (addr >= 'h1000 && addr < 'h2000 || addr == 'h0008 && wdata[9])) begin
          release_at = model.release_cycle(access);
          if (release_at != UNKNOWN) begin
            check(result.done == release_at, $sformatf(
                  "APB write of %04h in cycle %0d: completed in cycle %0d, expected %0d",
                  addr,
                  access,
                  result.done,
                  release_at
                  ));
          end
        end else begin
          check(result.waits == 0, $sformatf(
                "APB %s of %04h: %0d wait cycles, expected none",
                transfer_kind(
                    write
                ),
                addr,
                result.waits
                ));
        end
        if (!write && model.expected_read(addr, expected_data)) begin
          check(result.rdata == expected_data, $sformatf(
                "APB read of %04h: %08h, expected %08h", addr, result.rdata, expected_data));
        end
      end
      if (write && !result.slverr) model.write_effect(addr, wdata, result.done);
      @(negedge vif.clk);
      park();
    endtask

    task write(bit [15:0] addr, bit [31:0] data, output wv_apb_result_t result);
      transfer(1, addr, data, result);
    endtask

    task read(bit [15:0] addr, output bit [31:0] data, output wv_apb_result_t result);
      transfer(0, addr, '0, result);
      data = result.rdata;
    endtask
  endclass

  // environment

  class wv_env;
    virtual wv_dv_if vif;
    wv_random rng;
    wv_random noise;
    wv_model model;
    wv_header header;
    wv_lane_tx lanes[LANES];
    wv_gt_rx gt;
    wv_apb_host apb;
    bit eg_enable;
    bit spy_enable;

    // traffic
    int skew[LANES];
    bit traffic_on;
    bit draining;
    longint next_word0;
    bit [15:0] next_tick;
    wv_stim stims[$];
    int fill;
    wv_towers template;
    bit [7:0] lane_in_sync;
    bit starting;
    longint first_good;
    bit [7:0] startup_set;
    longint startup_word0;
    bit [15:0] startup_tick;
    wv_slot last_slot;
    int slot_count;
    longint reset_release;
    int lookahead;

    localparam int FILL_ZERO = 0;
    localparam int FILL_RANDOM = 1;
    localparam int FILL_SPARSE = 2;
    localparam int FILL_TEMPLATE = 3;

    function new(virtual wv_dv_if vif, bit eg_enable, bit spy_enable, bit [63:0] seed);
      this.vif = vif;
      this.eg_enable = eg_enable;
      this.spy_enable = spy_enable;
      rng = new(seed);
      noise = new(seed ^ 64'hA5A5_0F0F_3C3C_9696);
      model = new(eg_enable, spy_enable);
      header = new();
      foreach (lanes[k]) lanes[k] = new(k);
      gt  = new(vif, model);
      apb = new(vif, model);
      foreach (skew[k]) skew[k] = 0;
      fill = FILL_SPARSE;
      lane_in_sync = '0;
      lookahead = 2;
      traffic_on = 0;
    endfunction

    function longint now();
      return vif.cycle;
    endfunction

    task wait_cycles(int count);
      repeat (count) @(negedge vif.clk);
    endtask

    // until the falling edge of the given cycle
    task wait_until(longint cycle);
      if (vif.cycle > cycle)
        check(0, $sformatf("wait for cycle %0d, already at %0d", cycle, vif.cycle));
      while (vif.cycle < cycle) @(negedge vif.clk);
    endtask

    // one step per cycle at the falling edge: sample the outputs, then drive the inputs
    task run();
      forever begin
        @(negedge vif.clk);
        step(vif.cycle);
      end
    endtask

    function void step(longint cycle);
      bit [7:0] valid;
      logic [7:0][63:0] data;
      logic [7:0][3:0] sideband;
      gt.sample(cycle);
      while (traffic_on && cycle + lookahead >= next_word0) begin
        if (draining && stims.size() == 0) begin
          traffic_on = 0;
          break;
        end
        send_tick(cycle);
      end
      for (int k = 0; k < LANES; k++) begin
        bit lane_valid;
        bit [63:0] lane_data;
        bit [3:0] lane_sideband;
        lanes[k].word_at(cycle, lane_valid, lane_data, lane_sideband);
        valid[k] = lane_valid;
        data[k] = lane_valid ? lane_data : noise.next64();
        sideband[k] = lane_valid ? lane_sideband : 4'(noise.next64());
      end
      vif.rx_valid = valid;
      vif.rx_data = data;
      vif.rx_sideband = sideband;
    endfunction

    // asserted for the given number of cycles; traffic stops and the model forgets the frames in flight
    task reset_dut(int cycles = 4);
      @(negedge vif.clk);
      vif.rst_n = 0;
      apb.in_reset_window = 1;
      traffic_on = 0;
      foreach (lanes[k]) lanes[k].flush(vif.cycle);
      gt.abort();
      model.reset(vif.cycle);
      stims.delete();
      repeat (cycles) @(negedge vif.clk);
      vif.rst_n = 1;
      reset_release = vif.cycle;
      lane_in_sync = '0;
      last_slot = null;
      @(negedge vif.clk);
      @(negedge vif.clk);
      apb.in_reset_window = 0;
      model.reset(reset_release + 2);
    endtask

    // continuous traffic from the next cycles on; queued stimuli first, fill after them
    function void start_traffic(bit [15:0] first_tick);
      next_word0 = vif.cycle + lookahead + 2;
      next_tick = first_tick;
      traffic_on = 1;
      draining = 0;
      starting = 1;
      first_good = -1;
      startup_set = '0;
      model.idle_since_reset = 0;
    endfunction

    function void queue(wv_stim stim);
      stims.push_back(stim);
    endfunction

    // towers for a tick that the test left to the environment
    function wv_towers fill_towers();
      wv_towers towers = new();
      case (fill)
        FILL_ZERO: towers.clear();
        FILL_RANDOM: towers.fill_random(rng, 0, RAW_MAX);
        FILL_TEMPLATE: towers = template.copy();
        default: towers.fill_sparse(rng, 1200, 12, 30000);
      endcase
      return towers;
    endfunction

    function void send_tick(longint cycle);
      wv_stim stim;
      wv_slot slot = new();
      bit [15:0] tick;
      bit [15:0] shown[LANES];
      bit [7:0] enabled;
      bit [7:0] good;
      bit [7:0] in_sync_start;
      bit [15:0] aligner_tick;
      if (stims.size() > 0) stim = stims.pop_front();
      else stim = new();
      if (stim.towers == null) stim.towers = fill_towers();
      tick = stim.tick_given ? stim.tick : next_tick;
      next_tick = tick + 1;
      next_word0 += stim.delay;
      slot.index = slot_count++;
      slot.towers = stim.towers.copy();
      slot.stretch = stim.stretch;
      slot.stretched = stim.stretch > 0;
      good = '0;
      for (int k = 0; k < LANES; k++) begin
        wv_lane_fault fault = stim.fault[k];
        wv_frame frame;
        shown[k] = tick;
        slot.word0[k] = -1;
        slot.word15[k] = -1;
        if (fault != null && fault.dead) continue;
        if (fault != null) shown[k] = tick + 16'(fault.tick_offset);
        frame = lane_frame(k, stim.towers, shown[k], stim.flags);
        if (fault != null) begin
          if (fault.lane_id >= 0) frame.set_lane_id(4'(fault.lane_id));
          if (fault.index_word >= 0) frame.data[fault.index_word][63:60] = 4'(fault.index_value);
          frame.seal();
          if (fault.crc_error()) begin
            if (fault.flip_bit < 64) frame.data[fault.flip_word][fault.flip_bit] ^= 1'b1;
            else frame.sideband[fault.flip_word][fault.flip_bit-64] ^= 1'b1;
          end
        end
        lanes[k].push_frame(frame, next_word0 + skew[k] + (fault != null ? fault.delay : 0),
                            fault != null ? fault.gap_word : -1,
                            fault != null ? fault.gap_cycles : 0, slot.word0[k], slot.word15[k]);
        good[k] = fault == null || !(fault.crc_error() || fault.framing_error() || fault.timing_fault());
      end
      next_word0 += 16;

      // start-up: the ticks before the first one read are skipped and never expected
      if (starting) begin
        bit skip = 1;
        if (first_good < 0) choose_startup_set(slot, shown, good);
        else if (startup_word0 < first_good + COLLECT_END) begin
          startup_word0 += 16;
          startup_tick++;
        end else skip = 0;
        if (skip) begin
          slot.dropped = 1;
          slot.tick = tick;
          stim.slot = slot;
          return;
        end
        starting = 0;
        lane_in_sync = startup_set & model.lane_enable_at(startup_word0 + 1);
        note($sformatf(
             "start-up: first good frame complete in cycle %0d, tick %0d (word 0 in cycle %0d) read first",
             first_good,
             startup_tick,
             startup_word0
             ));
      end

      // read point and verdicts
      if (last_slot == null) begin
        slot.t_cycle = startup_word0 + 15;
        aligner_tick = startup_tick;
      end else begin
        slot.t_cycle = last_slot.t_cycle + 16 + stim.stretch;
        aligner_tick = last_slot.tick + 1;
      end
      enabled = model.lane_enable_at(slot.t_cycle + ROW0_READ - 2);
      in_sync_start = lane_in_sync & enabled;
      slot.out_of_sync = ~in_sync_start;

      // tick number by strict majority of the lanes in sync
      slot.tick = aligner_tick;
      slot.adopted = 0;
      if (last_slot != null) begin
        int lanes_in_sync = 0;
        for (int k = 0; k < LANES; k++) if (in_sync_start[k]) lanes_in_sync++;
        for (int k = 0; k < LANES; k++) begin
          int agree = 0;
          if (!in_sync_start[k] || shown[k] == aligner_tick) continue;
          for (int m = 0; m < LANES; m++) if (in_sync_start[m] && shown[m] == shown[k]) agree++;
          if (2 * agree > lanes_in_sync) begin
            slot.tick = shown[k];
            slot.adopted = 1;
          end
        end
      end
      slot.lane_fail = ~in_sync_start;
      slot.crc_event = '0;
      slot.framing_event = '0;
      slot.slip_event = '0;
      slot.skew_event = '0;
      for (int k = 0; k < LANES; k++) begin
        wv_lane_fault fault = stim.fault[k];
        if (!in_sync_start[k]) continue;
        if (fault != null && fault.crc_error()) begin
          slot.lane_fail[k] = 1;
          slot.crc_event[k] = 1;
        end
        if (fault != null && fault.lane_id >= 0 && fault.lane_id != k) begin
          slot.lane_fail[k] = 1;
          slot.framing_event[k] = 1;
        end
        if (fault != null && (fault.index_word >= 0 && fault.index_value != fault.index_word ||
                              fault.timing_fault())) begin
          slot.lane_fail[k] = 1;
          slot.framing_event[k] = 1;
          slot.slip_event[k] = 1;
        end
        if (shown[k] != slot.tick) begin
          slot.lane_fail[k]  = 1;
          slot.slip_event[k] = 1;
        end
      end
      lane_in_sync = lane_in_sync & ~slot.slip_event;

      slot.optional = 0;
      last_slot = slot;
      stim.slot = slot;
      model.add_slot(slot);
    endfunction

    // f, the largest set of lanes whose frames agree and its latest lane, from the first tick with a good frame
    function void choose_startup_set(wv_slot slot, bit [15:0] shown[LANES], bit [7:0] good);
      bit [7:0] taking = '0;
      bit [7:0] enabled;
      longint placed[LANES];
      int reference = -1;
      int best_size = 0;
      int read_point = -1;
      for (int k = 0; k < LANES; k++) begin
        enabled = model.lane_enable_at(slot.word15[k] + 2);
        if (!good[k] || !enabled[k]) continue;
        taking[k] = 1;
        if (reference < 0) reference = k;
        if (first_good < 0 || slot.word15[k] < first_good) first_good = slot.word15[k];
      end
      if (reference < 0) return;
      for (int k = 0; k < LANES; k++) begin
        if (taking[k])
          placed[k] = slot.word15[k] - 16 * longint'($signed(shown[k] - shown[reference]));
      end
      startup_set = '0;
      for (int mask = 1; mask < 256; mask++) begin
        longint low = 0;
        longint high = 0;
        int size = 0;
        if ((8'(mask) & ~taking) != 0) continue;
        for (int k = 0; k < LANES; k++) begin
          if (!mask[k]) continue;
          if (size == 0 || placed[k] < low) low = placed[k];
          if (size == 0 || placed[k] > high) high = placed[k];
          size++;
        end
        if (high - low > 8) continue;
        if (size > best_size) begin
          best_size   = size;
          startup_set = 8'(mask);
        end else if (size == best_size) begin
          for (int k = 0; k < LANES; k++) begin
            if (mask[k] != startup_set[k]) begin
              if (mask[k]) startup_set = 8'(mask);
              break;
            end
          end
        end
      end
      for (int k = 0; k < LANES; k++) begin
        if (startup_set[k] && (read_point < 0 || placed[k] > placed[read_point])) read_point = k;
      end
      startup_word0 = slot.word15[read_point] + 1;
      startup_tick  = shown[read_point] + 1;
    endfunction

    // no new ticks after the queued ones
    function void stop_traffic();
      draining = 1;
    endfunction

    task wait_sent(wv_stim stim);
      while (stim.slot == null) @(negedge vif.clk);
    endtask

    task wait_received(wv_slot slot);
      longint limit = slot.t_cycle + LATENCY + WORDS + 64;
      while (!slot.received && !slot.dropped && vif.cycle < limit) @(negedge vif.clk);
    endtask

    // registers by name, addresses from the C header
    function bit [15:0] address(string name, int first = -1, int second = -1);
      return header.address(name, first, second);
    endfunction

    task write_reg(string name, bit [31:0] data, int first = -1, int second = -1);
      wv_apb_result_t result;
      apb.write(address(name, first, second), data, result);
    endtask

    task read_reg(string name, output bit [31:0] data, input int first = -1, input int second = -1);
      wv_apb_result_t result;
      apb.read(address(name, first, second), data, result);
    endtask

    // every staging word of the set, back to back
    task write_coefficients(wv_coef_set set);
      wv_apb_result_t result;
      for (int r = 0; r < ROWS; r++) begin
        for (int col = 0; col < COLS; col++) begin
          apb.write(address("COEF_A", r, col), set.word_a(r, col), result);
          apb.write(address("COEF_B", r, col), set.word_b(r, col), result);
          apb.write(address("PEDESTAL", r, col), set.word_pedestal(r, col), result);
        end
      end
    endtask

    task write_coefficient_rows(wv_coef_set set, int rows[$]);
      wv_apb_result_t result;
      foreach (rows[i]) begin
        for (int col = 0; col < COLS; col++) begin
          apb.write(address("COEF_A", rows[i], col), set.word_a(rows[i], col), result);
          apb.write(address("COEF_B", rows[i], col), set.word_b(rows[i], col), result);
          apb.write(address("PEDESTAL", rows[i], col), set.word_pedestal(rows[i], col), result);
        end
      end
    endtask

    task commit(output wv_apb_result_t result);
      bit [7:0] enables = 8'(model.value_at(model.lane_enable_changes, 64'h7FFF_FFFF_FFFF_FFFF));
      apb.write(address("CTRL"), {21'h0, 1'b0, 1'b1, 1'b0, enables}, result);
    endtask

    // every counter against the model, each read where no event is near
    task check_counters();
      check_counter("FRAMES_SENT", -1);
      check_counter("ADOPTIONS", -1);
      check_counter("STRETCHES", -1);
      for (int k = 0; k < LANES; k++) begin
        check_counter("CRC_ERR", k);
        check_counter("FRAMING_ERR", k);
        check_counter("SLIP", k);
        check_counter("SKEW_ERR", k);
      end
    endtask

    task check_counter(string name, int lane);
      bit ambiguous = 1;
      int unsigned expected;
      bit [31:0] value;
      wv_apb_result_t result;
      int tries = 0;
      while (1) begin
        expected = model.counter_value(name, lane < 0 ? 0 : lane, vif.cycle, ambiguous);
        if (!ambiguous || tries > 64) break;
        tries++;
        @(negedge vif.clk);
      end
      check(!ambiguous, $sformatf("%s[%0d]: no quiet cycle to read it", name, lane));
      apb.read(address(name, lane), value, result);
      check(value == expected, $sformatf(
            "%s%s: %0d, expected %0d",
            name,
            lane >= 0 ? $sformatf(
                "[%0d]", lane
            ) : "",
            value,
            expected
            ));
    endtask

    // traffic stops after the queued ticks, and every frame due has come
    task drain();
      longint last_due = 0;
      stop_traffic();
      while (traffic_on) @(negedge vif.clk);
      foreach (model.slots[i]) begin
        if (model.slots[i].t_cycle + LATENCY + WORDS > last_due) begin
          last_due = model.slots[i].t_cycle + LATENCY + WORDS;
        end
      end
      while (vif.cycle < last_due && model.slots.size() > 0) @(negedge vif.clk);
      foreach (model.slots[i]) begin
        check(model.slots[i].optional, $sformatf(
              "no frame for tick %0d, due in cycle %0d",
              model.slots[i].tick,
              model.slots[i].t_cycle + LATENCY
              ));
        model.slots[i].dropped = 1;
      end
      model.slots.delete();
      model.previous_arrival = 0;
      last_slot = null;
    endtask

    task finish();
      drain();
    endtask

    task configure(wv_coef_set set);
      wv_apb_result_t result;
      write_coefficients(set);
      commit(result);
    endtask

    task write_thresholds(wv_thresholds thr);
      write_reg("JET_THR", thr.jet);
      write_reg("EG_THR", thr.eg);
      write_reg("EM_CUT", thr.em_cut);
      write_reg("ISO_THR", thr.iso);
      write_reg("HT_THR", thr.ht);
    endtask
  endclass

  // every test extends this class and fills in body()
  virtual class wv_test;
    string name;
    wv_env env;

    function new(string name);
      this.name = name;
    endfunction

    pure virtual task body();
  endclass

endpackage
