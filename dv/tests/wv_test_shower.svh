class wv_test_shower extends wv_test;

  localparam bit [31:0] VECTOR_MAGIC = 32'h5756_5643;
  localparam int MAX_TICKS = 64;
  localparam int MAX_SHOWERS = 4;
  localparam real FIXED_SCALE = 16777216.0;

  bit [31:0] meta[3];
  bit [75:0] coef_lines[ROWS*COLS];
  bit [29:0] raw_lines[MAX_TICKS*ROWS*COLS];
  bit [319:0] truth_lines[MAX_TICKS*MAX_SHOWERS];
  int ticks;
  int showers;

  function new();
    super.new("shower");
  endfunction

  function real fixed_to_real(bit [63:0] value);
    return real'(longint'(value)) / FIXED_SCALE;
  endfunction

  function real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function bit load(string folder);
    int fd;
    string meta_path = {folder, "/top_shower_meta.hex"};
    fd = $fopen(meta_path, "r");
    if (fd == 0) begin
      check(0, $sformatf("no shower vectors at %s", meta_path));
      return 0;
    end
    foreach (meta[i]) if ($fscanf(fd, "%h", meta[i]) != 1) meta[i] = '0;
    $fclose(fd);
    ticks   = int'(meta[1]);
    showers = int'(meta[2]);
    if (meta[0] != VECTOR_MAGIC || ticks < 1 || ticks > MAX_TICKS || showers < 1 ||
        showers > MAX_SHOWERS) begin
      check(0, $sformatf("shower vectors at %s are not readable", meta_path));
      return 0;
    end
    $readmemh({folder, "/top_shower_coef.hex"}, coef_lines);
    $readmemh({folder, "/top_shower_ticks.hex"}, raw_lines, 0, ticks * ROWS * COLS - 1);
    $readmemh({folder, "/top_shower_truth.hex"}, truth_lines, 0, ticks * showers - 1);
    return 1;
  endfunction

  // every jet and cluster holds one shower tower, so J and G are its E and F3 its F
  function void check_frame(int tick, wv_slot slot);
    int jets_seen = 0;
    int clusters_seen = 0;
    string label = $sformatf("shower tick %0d", tick);
    for (int k = 0; k < LIST_LENGTH; k++) begin
      if (slot.actual.data[k][30]) jets_seen++;
      if (slot.actual.data[8+k][50]) clusters_seen++;
    end
    check(jets_seen == showers, $sformatf("%s: %0d jets, expected %0d", label, jets_seen, showers));
    if (env.eg_enable) begin
      check(clusters_seen == showers, $sformatf(
            "%s: %0d clusters, expected %0d", label, clusters_seen, showers));
    end
    for (int i = 0; i < showers; i++) begin
      bit [319:0] line = truth_lines[tick*showers+i];
      int row = int'(line[319:316]);
      int col = int'(line[315:312]);
      real e_true = fixed_to_real(line[255:192]);
      real f_true = fixed_to_real(line[191:128]);
      real bound_e = fixed_to_real(line[127:64]);
      real bound_f = fixed_to_real(line[63:0]);
      bit jet_found = 0;
      bit cluster_found = 0;
      for (int k = 0; k < LIST_LENGTH; k++) begin
        bit [63:0] jet = slot.actual.data[k];
        bit [63:0] cluster = slot.actual.data[8+k];
        if (jet[30] && int'(jet[24:21]) == row - 2 && int'(jet[28:25]) == col - 2) begin
          jet_found = 1;
          check(magnitude(real'(jet[20:0]) - e_true) <= bound_e, $sformatf(
                "%s: jet J %0d of the shower at (%0d, %0d), true E %f, bound %f",
                label,
                jet[20:0],
                row,
                col,
                e_true,
                bound_e
                ));
        end
        if (cluster[50] && int'(cluster[43:40]) == row - 1 && int'(cluster[47:44]) == col - 1) begin
          cluster_found = 1;
          check(magnitude(real'(cluster[19:0]) - e_true) <= bound_e, $sformatf(
                "%s: cluster G %0d of the shower at (%0d, %0d), true E %f, bound %f",
                label,
                cluster[19:0],
                row,
                col,
                e_true,
                bound_e
                ));
          check(magnitude(real'(cluster[39:20]) - f_true) <= bound_f, $sformatf(
                "%s: cluster F3 %0d of the shower at (%0d, %0d), true F %f, bound %f",
                label,
                cluster[39:20],
                row,
                col,
                f_true,
                bound_f
                ));
        end
      end
      check(
          jet_found, $sformatf(
          "%s: no jet at (%0d, %0d) for the shower at (%0d, %0d)", label, row - 2, col - 2, row, col
          ));
      if (env.eg_enable) begin
        check(cluster_found, $sformatf(
              "%s: no cluster at (%0d, %0d) for the shower at (%0d, %0d)",
              label,
              row - 1,
              col - 1,
              row,
              col
              ));
      end
    end
  endfunction

  virtual task body();
    wv_coef_set set = new();
    wv_apb_result_t result;
    wv_stim stims[$];
    string folder;
    if (!$value$plusargs("vectors=%s", folder)) folder = "build/vectors";
    if (!load(folder)) return;

    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) begin
        bit [75:0] line = coef_lines[r*COLS+col];
        set.set_tower(r, col, int'(line[75:62]), int'(line[61:48]), int'(line[47:34]),
                      int'(line[33:20]), int'(line[19:10]), int'(line[9:0]));
      end
    end
    env.write_coefficients(set);
    env.commit(result);
    env.write_reg("JET_THR", 1);
    env.write_reg("EG_THR", 1);
    env.write_reg("EM_CUT", 0);
    env.write_reg("ISO_THR", 0);
    env.write_reg("HT_THR", 1);

    // quiet ticks until start-up is over, then the showers back to back
    env.fill = env.FILL_TEMPLATE;
    env.template = new();
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++)
      env.template.set(r, col, set.ped_s[r][col], set.ped_c[r][col]);
    end
    env.start_traffic(16'h3000);
    env.wait_cycles(16 * 6);
    for (int tick = 0; tick < ticks; tick++) begin
      wv_stim stim = new();
      stim.towers = new();
      for (int r = 0; r < ROWS; r++) begin
        for (int col = 0; col < COLS; col++) begin
          bit [29:0] raw = raw_lines[(tick*ROWS+r)*COLS+col];
          stim.towers.set(r, col, int'(raw[29:15]), int'(raw[14:0]));
        end
      end
      env.queue(stim);
      stims.push_back(stim);
    end
    foreach (stims[tick]) begin
      env.wait_sent(stims[tick]);
      env.wait_received(stims[tick].slot);
      check(stims[tick].slot.received, $sformatf("no frame for shower tick %0d", tick));
      if (stims[tick].slot.received) check_frame(tick, stims[tick].slot);
    end
  endtask

endclass

initial begin
  static wv_test_shower test = new();
  tests.push_back(test);
end
