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
      info.moved,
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
    frame.set_flags(
        {7'h00, info.moved, !info.configured, info.stretched, info.adopted, info.lane_fail != 0});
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
    check(a[30] == e[30], $sformatf("%s jet %0d: valid %0d, expected %0d", label, k, a[30], e[30]));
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
        "%s: region E_T %0d, expected %0d", label, actual.data[0][54:32], expected.data[0][54:32]));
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
  check(actual.data[3][59] == expected.data[3][59], $sformatf(
        "%s: moved %0d, expected %0d", label, actual.data[3][59], expected.data[3][59]));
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
