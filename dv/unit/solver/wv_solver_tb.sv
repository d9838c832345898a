module tb;
  import wv_pkg::*;

  localparam int unsigned NUM_TOWERS = NUM_ROWS * NUM_COLS;
  localparam int unsigned MAX_SETS = 8;
  localparam int unsigned MAX_TICKS = 48;
  localparam int unsigned META_WORDS = 3 + MAX_TICKS;
  localparam logic [31:0] VECTOR_MAGIC = 32'h5756_5643;
  localparam real FIXED_SCALE = 16777216.0;
  localparam int unsigned VECTOR_W = 448;
  localparam int unsigned COEF_LINE_W = 4 * COEF_W + 2 * PED_W;
  localparam int unsigned REC_W = $bits(tick_rec_t);
  localparam int unsigned RAW_TOWER_W = $bits(raw_tower_t);

  // rx row k at t-12+k, hold row k at t+3+k
  localparam int unsigned SOLVER_DELAY = 15;
  localparam int unsigned REC_HOLD_CYCLES = 16;
  localparam int unsigned MAX_GAP = 8;
  localparam int unsigned WATCHDOG_CYCLES = 300000;
  localparam int unsigned ERROR_LIMIT = 200;

  typedef struct packed {
    logic [RAW_W-1:0] s;
    logic [RAW_W-1:0] c;
    logic [E_W-1:0]   e;
    logic [F_W-1:0]   f;
    logic             sat;
    logic             shower;
    logic [63:0]      e_ref;
    logic [63:0]      f_ref;
    logic [63:0]      e_true;
    logic [63:0]      f_true;
    logic [63:0]      bound_e;
    logic [63:0]      bound_f;
  } vector_t;

  typedef struct {
    int                    cycle;
    int                    seq;
    int                    row;
    tower_t [NUM_COLS-1:0] towers;
    logic [NUM_COLS-1:0]   known;
  } expected_row_t;

  logic                             clk;
  logic                             rst_n;
  raw_row_t                         rx_solver_row;
  logic                             rx_solver_rec_valid;
  tick_rec_t                        rx_solver_rec;
  align_state_e                     rx_solver_state;
  logic                             ctrl_solver_stage_write;
  logic         [TOWER_INDEX_W-1:0] ctrl_solver_stage_tower;
  stage_word_e                      ctrl_solver_stage_word;
  logic         [   APB_DATA_W-1:0] ctrl_solver_stage_wdata;
  logic         [TOWER_INDEX_W-1:0] ctrl_solver_stage_read_tower;
  stage_word_e                      ctrl_solver_stage_read_word;
  logic                             ctrl_solver_commit;
  logic         [   APB_DATA_W-1:0] solver_ctrl_stage_rdata;
  logic                             solver_ctrl_pending;
  logic                             solver_ctrl_copy;
  logic         [      EPOCH_W-1:0] solver_ctrl_epoch;
  logic                             solver_ctrl_configured;
  tower_row_t                       hold_engine_row;
  tick_rec_t                        hold_engine_rec;

  wv_tower_solver dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .rx_solver_row               (rx_solver_row),
      .rx_solver_rec_valid         (rx_solver_rec_valid),
      .rx_solver_rec               (rx_solver_rec),
      .rx_solver_state             (rx_solver_state),
      .ctrl_solver_stage_write     (ctrl_solver_stage_write),
      .ctrl_solver_stage_tower     (ctrl_solver_stage_tower),
      .ctrl_solver_stage_word      (ctrl_solver_stage_word),
      .ctrl_solver_stage_wdata     (ctrl_solver_stage_wdata),
      .ctrl_solver_stage_read_tower(ctrl_solver_stage_read_tower),
      .ctrl_solver_stage_read_word (ctrl_solver_stage_read_word),
      .ctrl_solver_commit          (ctrl_solver_commit),
      .solver_ctrl_stage_rdata     (solver_ctrl_stage_rdata),
      .solver_ctrl_pending         (solver_ctrl_pending),
      .solver_ctrl_copy            (solver_ctrl_copy),
      .solver_ctrl_epoch           (solver_ctrl_epoch),
      .solver_ctrl_configured      (solver_ctrl_configured),
      .hold_engine_row             (hold_engine_row),
      .hold_engine_rec             (hold_engine_rec)
  );

  // test vectors
  logic          [   VECTOR_W-1:0] tick_memory              [MAX_TICKS*NUM_TOWERS];
  logic          [COEF_LINE_W-1:0] coef_memory              [ MAX_SETS*NUM_TOWERS];
  logic          [           31:0] meta_memory              [          META_WORDS];
  string                           test_name;
  string                           vector_dir;

  // results
  int                              error_count = 0;
  int                              check_count = 0;
  int                              vector_count = 0;
  real                             worst_e_ref = 0.0;
  real                             worst_f_ref = 0.0;
  real                             worst_shower_e = 0.0;
  real                             worst_shower_f = 0.0;
  real                             worst_shower_ratio = 0.0;

  // time
  int                              cycle = 0;

  // reference state, each value as seen during the current cycle
  coef_t                           staging_model            [          NUM_TOWERS];
  logic          [            2:0] staging_known            [          NUM_TOWERS];
  coef_t                           active_model             [          NUM_TOWERS];
  logic          [            2:0] active_known             [          NUM_TOWERS];
  coef_t                           previous_model           [          NUM_TOWERS];
  logic                            pending_model = 1'b0;
  logic          [    EPOCH_W-1:0] epoch_model = '0;
  logic                            configured_model = 1'b0;
  logic                            copied_since_row0 = 1'b0;
  int                              copy_count = 0;

  // commit stimulus quality
  int                              sense_total = 0;
  int                              sense_unique = 0;

  // tick plans, keyed by sequence number
  raw_tower_t                      plan_raw                 [int];
  tick_rec_t                       plan_rec                 [int];
  int                              plan_gap                 [int];
  int                              plan_vector              [int];
  int                              plan_row0_cycle          [int];
  logic          [    EPOCH_W-1:0] used_epoch               [int];
  logic                            used_configured          [int];
  int                              tick_queue               [                   $];
  int                              next_seq = 0;
  int                              ticks_done = 0;
  int                              drive_seq = -1;

  // stream settings
  bit                              auto_ticks = 1'b0;
  bit                              random_records = 1'b0;
  bit                              sensitive_raw = 1'b1;
  int                              gap_percent = 0;

  expected_row_t                   expected_rows            [                   $];
  int                              rec_windows              [                   $];
  int                              last_write_tower = 0;
  bit                              sweep_reads = 1'b0;
  int                              sweep_tower = 0;
  int                              sweep_word = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  function automatic void fail(input string message);
    error_count++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    check_count++;
    if (!condition) fail(message);
  endfunction

  // the solve exactly as the specification writes it
  function automatic tower_t spec_solve(input raw_tower_t raw, input coef_t coef);
    longint s;
    longint c;
    longint e;
    longint f;
    longint e_out;
    longint f_out;
    tower_t result;
    s = longint'(raw.s) - longint'(coef.ped_s);
    c = longint'(raw.c) - longint'(coef.ped_c);
    e = longint'(coef.a_s) * s - longint'(coef.a_c) * c;
    f = longint'(coef.b_c) * c - longint'(coef.b_s) * s;
    e_out = (e + 64'sd4096) >>> COEF_FRAC;
    f_out = (f + 64'sd4096) >>> COEF_FRAC;
    if (e_out < 0) e_out = 0;
    if (e_out > 65535) e_out = 65535;
    if (f_out < 0) f_out = 0;
    if (f_out > e_out) f_out = e_out;
    result.e   = E_W'(e_out);
    result.f   = F_W'(f_out);
    result.sat = (raw.s == RAW_FULL_SCALE) || (raw.c == RAW_FULL_SCALE);
    return result;
  endfunction

  // words of one set taken from another: bit 0 word A, bit 1 word B, bit 2 pedestals
  function automatic coef_t mix_sets(input coef_t base, input coef_t other, input int mask);
    coef_t result;
    result = base;
    if (mask[0]) begin
      result.a_s = other.a_s;
      result.a_c = other.a_c;
    end
    if (mask[1]) begin
      result.b_s = other.b_s;
      result.b_c = other.b_c;
    end
    if (mask[2]) begin
      result.ped_s = other.ped_s;
      result.ped_c = other.ped_c;
    end
    return result;
  endfunction

  function automatic logic [APB_DATA_W-1:0] staging_word(input coef_t coef, input int word);
    case (stage_word_e'(word))
      STAGE_WORD_A: return {2'b00, coef.a_c, 2'b00, coef.a_s};
      STAGE_WORD_B: return {2'b00, coef.b_c, 2'b00, coef.b_s};
      default: return {6'b0, coef.ped_c, 6'b0, coef.ped_s};
    endcase
  endfunction

  // staging addresses are {column, row}, the model indexes row * 16 + column
  function automatic logic [TOWER_INDEX_W-1:0] stage_address(input int tower);
    return {COL_W'(tower % NUM_COLS), ROW_W'(tower / NUM_COLS)};
  endfunction

  function automatic int tower_of(input logic [TOWER_INDEX_W-1:0] address);
    return int'(address[ROW_W-1:0]) * NUM_COLS + int'(address[TOWER_INDEX_W-1:ROW_W]);
  endfunction

  function automatic real fixed_to_real(input logic [63:0] value);
    return real'(longint'(value)) / FIXED_SCALE;
  endfunction

  function automatic real magnitude(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic bit row_is(input int row);
    return rx_solver_row.valid && (int'(rx_solver_row.row) == row);
  endfunction

  // copy at the end of this cycle, as the commit rules give it
  function automatic bit copy_this_cycle();
    return pending_model && ((rx_solver_state != ALIGN_RUN) || row_is(NUM_ROWS - 1));
  endfunction

  function automatic bit copy_next_expected();
    if (rx_solver_state != ALIGN_RUN) return ctrl_solver_commit;
    return (pending_model || ctrl_solver_commit) && row_is(NUM_ROWS - 2);
  endfunction

  // random values for commit tests, chosen so that every word moves E or F
  function automatic coef_t sensitive_coef();
    coef_t coef;
    coef.a_s   = COEF_W'($urandom_range(16383, 8192));
    coef.a_c   = COEF_W'($urandom_range(2048, 0));
    coef.b_s   = COEF_W'($urandom_range(1024, 0));
    coef.b_c   = COEF_W'($urandom_range(8192, 4096));
    coef.ped_s = PED_W'($urandom_range(1023, 0));
    coef.ped_c = PED_W'($urandom_range(1023, 0));
    return coef;
  endfunction

  function automatic raw_tower_t random_raw(input int tower);
    raw_tower_t raw;
    int s;
    int c;
    if (!sensitive_raw) begin
      raw.s = RAW_W'($urandom);
      raw.c = RAW_W'($urandom);
      if ($urandom_range(15, 0) == 0) raw.s = RAW_FULL_SCALE;
      if ($urandom_range(15, 0) == 0) raw.c = RAW_FULL_SCALE;
      return raw;
    end
    s = $urandom_range(14000, 2000);
    c = $urandom_range(s * 6 / 10, s * 3 / 10);
    raw.s = RAW_W'(s + 1023);
    raw.c = RAW_W'(c + 1023);
    return raw;
  endfunction

  function automatic tick_rec_t random_record();
    tick_rec_t record;
    record = '0;
    record.tick = TICK_W'($urandom);
    if (random_records) begin
      case ($urandom_range(
          5, 0
      ))
        0: record.lane_fail = '0;
        1: record.lane_fail = '1;
        2: record.lane_fail = NUM_LANES'(1) << $urandom_range(NUM_LANES - 1, 0);
        default: record.lane_fail = NUM_LANES'($urandom);
      endcase
      record.out_of_sync = NUM_LANES'($urandom) & record.lane_fail;
      record.adopted = 1'($urandom);
      record.stretched = 1'($urandom);
    end

    return record;
  endfunction

  function automatic int random_gap();
    if ($urandom_range(99, 0) >= gap_percent) return 0;
    return $urandom_range(MAX_GAP, 1);
  endfunction

  function automatic int plan_tick(input int vector_tick);
    int seq;
    vector_t line;
    seq = next_seq++;
    for (int tower = 0; tower < NUM_TOWERS; tower++) begin
      if (vector_tick >= 0) begin
        line = vector_t'(tick_memory[vector_tick*NUM_TOWERS+tower]);
        plan_raw[seq*NUM_TOWERS+tower] = {line.c, line.s};
      end else begin
        plan_raw[seq*NUM_TOWERS+tower] = random_raw(tower);
      end
    end
    plan_rec[seq] = random_record();
    plan_gap[seq] = random_gap();
    plan_vector[seq] = vector_tick;
    return seq;
  endfunction

  // row stream
  initial begin
    int row;
    int gap_left;
    int seq;
    row = 0;
    gap_left = 0;
    seq = -1;
    rx_solver_row = '0;
    rx_solver_rec_valid = 1'b0;
    rx_solver_rec = '0;
    forever begin
      step();
      rx_solver_row.valid = 1'b0;
      rx_solver_row.row   = ROW_W'($urandom);
      for (int col = 0; col < NUM_COLS; col++) rx_solver_row.towers[col] = RAW_TOWER_W'($urandom);
      // the receiver holds its record until the next one
      rx_solver_rec_valid = 1'b0;
      drive_seq = -1;
      if (gap_left > 0) begin
        gap_left--;
      end else begin
        if (row == 0 && tick_queue.size() == 0 && auto_ticks && rst_n)
          tick_queue.push_back(plan_tick(-1));
        if (row > 0 || tick_queue.size() > 0) begin
          if (row == 0) seq = tick_queue.pop_front();
          rx_solver_row.valid = 1'b1;
          rx_solver_row.row   = ROW_W'(row);
          for (int col = 0; col < NUM_COLS; col++) begin
            rx_solver_row.towers[col] = plan_raw[seq*NUM_TOWERS+row*NUM_COLS+col];
          end
          drive_seq = seq;
          if (row == NUM_ROWS - 1) begin
            rx_solver_rec_valid = 1'b1;
            rx_solver_rec = plan_rec[seq];
            gap_left = plan_gap[seq];
            row = 0;
            ticks_done++;
          end else begin
            row++;
          end
        end
      end
    end
  end

  // staging reads, random or swept
  initial begin
    ctrl_solver_stage_read_tower = '0;
    ctrl_solver_stage_read_word  = STAGE_WORD_A;
    forever begin
      step();
      if (sweep_reads) begin
        ctrl_solver_stage_read_tower = stage_address(sweep_tower);
        ctrl_solver_stage_read_word  = stage_word_e'(sweep_word);
      end else begin
        if ($urandom_range(3, 0) == 0) begin
          ctrl_solver_stage_read_tower = stage_address(last_write_tower);
        end else begin
          ctrl_solver_stage_read_tower = TOWER_INDEX_W'($urandom);
        end
        ctrl_solver_stage_read_word = stage_word_e'($urandom_range(2, 0));
      end
    end
  end

  // reference model: inputs of this cycle give the state seen in the next
  function automatic void update_model();
    bit copy;
    expected_row_t entry;
    int tower;
    int word;
    int seq;
    if (!rst_n) begin
      pending_model = 1'b0;
      epoch_model = '0;
      configured_model = 1'b0;
    end else begin

      // rows at the coefficient stage use the set active in this cycle
      if (rx_solver_row.valid) begin
        seq = drive_seq;
        entry.cycle = cycle + SOLVER_DELAY;
        entry.seq = seq;
        entry.row = int'(rx_solver_row.row);
        for (int col = 0; col < NUM_COLS; col++) begin
          tower = entry.row * NUM_COLS + col;
          entry.known[col] = !configured_model || (active_known[tower] == 3'b111);
          if (!configured_model) entry.towers[col] = '0;
          else entry.towers[col] = spec_solve(rx_solver_row.towers[col], active_model[tower]);
          measure_sensitivity(rx_solver_row.towers[col], tower, entry.row);
        end
        expected_rows.push_back(entry);
        if (entry.row == 0) begin
          used_epoch[seq] = epoch_model;
          used_configured[seq] = configured_model;
          plan_row0_cycle[seq] = cycle;
          rec_windows.push_back(seq);
          copied_since_row0 = 1'b0;
        end else if (used_epoch[seq] != epoch_model || used_configured[seq] != configured_model) begin
          fail("bench: the set changed inside a tick");
        end
      end

      // copy and commit request
      copy = copy_this_cycle();
      check(
          solver_ctrl_copy == copy, $sformatf(
          "copy output is %0b, but the copy at the end of this cycle is %0b", solver_ctrl_copy, copy
          ));
      if (copy) begin
        for (int index = 0; index < NUM_TOWERS; index++) begin
          previous_model[index] = active_model[index];
          active_model[index]   = staging_model[index];
          active_known[index]   = staging_known[index];
        end
        epoch_model++;
        configured_model  = 1'b1;
        copied_since_row0 = 1'b1;
        copy_count++;
      end
      pending_model = (pending_model && !copy) || ctrl_solver_commit;

      // staging write lands after the copy took its contents
      if (ctrl_solver_stage_write) begin
        tower = tower_of(ctrl_solver_stage_tower);
        word  = int'(ctrl_solver_stage_word);
        case (stage_word_e'(word))
          STAGE_WORD_A: begin
            staging_model[tower].a_s = ctrl_solver_stage_wdata[13:0];
            staging_model[tower].a_c = ctrl_solver_stage_wdata[29:16];
          end
          STAGE_WORD_B: begin
            staging_model[tower].b_s = ctrl_solver_stage_wdata[13:0];
            staging_model[tower].b_c = ctrl_solver_stage_wdata[29:16];
          end
          default: begin
            staging_model[tower].ped_s = ctrl_solver_stage_wdata[9:0];
            staging_model[tower].ped_c = ctrl_solver_stage_wdata[25:16];
          end
        endcase
        staging_known[tower][word] = 1'b1;
        last_write_tower = tower;
      end
    end
  endfunction

  // how many boundary towers would show a mix of two sets
  function automatic void measure_sensitivity(input raw_tower_t raw, input int tower,
                                              input int row);
    coef_t right;
    coef_t other;
    coef_t mixed;
    tower_t expected;
    bit unique_result;
    bit applies;
    applies = 1'b0;
    if (!configured_model) return;
    if ((row == NUM_ROWS - 2 || row == NUM_ROWS - 1) && (pending_model || ctrl_solver_commit)
        && rx_solver_state == ALIGN_RUN) begin
      right   = active_model[tower];
      other   = staging_model[tower];
      applies = 1'b1;
    end else if (row == 0 && copied_since_row0) begin
      right   = active_model[tower];
      other   = previous_model[tower];
      applies = 1'b1;
    end
    if (!applies || right == other) return;
    expected = spec_solve(raw, right);
    unique_result = 1'b1;
    for (int mask = 1; mask < 8; mask++) begin
      mixed = mix_sets(right, other, mask);
      if (mixed != right && spec_solve(raw, mixed) == expected) unique_result = 1'b0;
    end
    sense_total++;
    if (unique_result) sense_unique++;
  endfunction

  // outputs against the state the model gives for this cycle
  function automatic void check_outputs();
    expected_row_t entry;
    tick_rec_t expected_rec;
    tower_t expected;
    tower_t seen;
    int seq;
    logic [APB_DATA_W-1:0] read_expected;
    int read_tower;
    int read_word;
    if (!rst_n) begin
      check(
          !hold_engine_row.valid && !solver_ctrl_pending && !solver_ctrl_configured
            && solver_ctrl_epoch == '0,
          "outputs not cleared during reset");
    end else begin
      check(solver_ctrl_pending === pending_model, $sformatf(
            "pending %0b, expected %0b", solver_ctrl_pending, pending_model));
      check(solver_ctrl_epoch === epoch_model, $sformatf(
            "epoch %0d, expected %0d", solver_ctrl_epoch, epoch_model));
      check(solver_ctrl_configured === configured_model, $sformatf(
            "configured %0b, expected %0b", solver_ctrl_configured, configured_model));

      // staging read port
      read_tower = tower_of(ctrl_solver_stage_read_tower);
      read_word  = int'(ctrl_solver_stage_read_word);
      if (staging_known[read_tower][read_word]) begin
        read_expected = staging_word(staging_model[read_tower], read_word);
        check(solver_ctrl_stage_rdata === read_expected, $sformatf(
              "staging read of tower %0d word %0d gave %h, expected %h",
              read_tower,
              read_word,
              solver_ctrl_stage_rdata,
              read_expected
              ));
      end

      // solved rows
      if (expected_rows.size() > 0 && expected_rows[0].cycle < cycle) begin
        fail("bench: an expected row was skipped");
        void'(expected_rows.pop_front());
      end
      if (expected_rows.size() > 0 && expected_rows[0].cycle == cycle) begin
        entry = expected_rows.pop_front();
        check_row(entry);
      end else begin
        check(hold_engine_row.valid === 1'b0, "hold row valid where no row was expected");
      end

      // tick record from row 0 out to row 15 out
      while (rec_windows.size() > 0
             && cycle > plan_row0_cycle[rec_windows[0]] + SOLVER_DELAY + REC_HOLD_CYCLES - 1) begin
        void'(rec_windows.pop_front());
      end
      if (rec_windows.size() > 0 && cycle >= plan_row0_cycle[rec_windows[0]] + SOLVER_DELAY) begin
        seq = rec_windows[0];
        expected_rec = plan_rec[seq];
        expected_rec.epoch = used_epoch[seq];
        expected_rec.configured = used_configured[seq];
        check(hold_engine_rec === expected_rec, $sformatf(
              "hold record %p, expected %p", hold_engine_rec, expected_rec));
      end
    end
  endfunction

  // one process checks and then steps the model, so the two never race
  always @(negedge clk) begin
    check_outputs();
    update_model();
    if (error_count >= ERROR_LIMIT) begin
      $display("too many errors, stopping");
      finish_test();
    end
  end

  always @(posedge clk) cycle++;

  function automatic void check_row(input expected_row_t entry);
    tower_t expected;
    tower_t seen;
    tick_rec_t record;
    int lane;
    int vector_tick;
    vector_t line;
    tower_t from_vector;
    real e_seen;
    real f_seen;
    real difference;
    record = plan_rec[entry.seq];
    vector_tick = plan_vector[entry.seq];
    check(hold_engine_row.valid === 1'b1 && int'(hold_engine_row.row) == entry.row, $sformatf(
          "hold row valid %b row %0d, expected row %0d of tick %0d",
          hold_engine_row.valid,
          hold_engine_row.row,
          entry.row,
          entry.seq
          ));
    for (int col = 0; col < NUM_COLS; col++) begin
      lane = col / COLS_PER_LANE;
      seen = hold_engine_row.towers[col];
      expected = record.lane_fail[lane] ? tower_t'('0) : entry.towers[col];
      if (entry.known[col] || record.lane_fail[lane]) begin
        check(seen === expected, $sformatf(
              "tick %0d row %0d col %0d: E %0d F %0d sat %0b, expected E %0d F %0d sat %0b",
              entry.seq,
              entry.row,
              col,
              seen.e,
              seen.f,
              seen.sat,
              expected.e,
              expected.f,
              expected.sat
              ));
      end

      // numerics against the double-precision model
      if (vector_tick >= 0 && !record.lane_fail[lane]) begin
        line = vector_t'(tick_memory[vector_tick*NUM_TOWERS+entry.row*NUM_COLS+col]);
        from_vector.e = line.e;
        from_vector.f = line.f;
        from_vector.sat = line.sat;
        if (entry.towers[col] !== from_vector)
          fail("bench: the integer model disagrees with the vectors");
        vector_count++;
        e_seen = real'(seen.e);
        f_seen = real'(seen.f);
        difference = magnitude(e_seen - fixed_to_real(line.e_ref));
        if (difference > worst_e_ref) worst_e_ref = difference;
        check(difference <= 1.0, $sformatf(
              "row %0d col %0d: E %0d is %f LSB from the double solve %f",
              entry.row,
              col,
              seen.e,
              difference,
              fixed_to_real(
                  line.e_ref
              )
              ));
        difference = magnitude(f_seen - fixed_to_real(line.f_ref));
        if (difference > worst_f_ref) worst_f_ref = difference;
        check(difference <= 1.0, $sformatf(
              "row %0d col %0d: F %0d is %f LSB from the double solve %f",
              entry.row,
              col,
              seen.f,
              difference,
              fixed_to_real(
                  line.f_ref
              )
              ));
        if (line.shower) check_shower(line, seen, entry.row, col);
      end
    end
  endfunction

  function automatic void check_shower(input vector_t line, input tower_t seen, input int row,
                                       input int col);
    real difference;
    real bound;
    difference = magnitude(real'(seen.e) - fixed_to_real(line.e_true));
    bound = fixed_to_real(line.bound_e);
    if (difference > worst_shower_e) worst_shower_e = difference;
    if (bound > 0.0 && difference / bound > worst_shower_ratio)
      worst_shower_ratio = difference / bound;
    check(difference <= bound, $sformatf(
          "row %0d col %0d: E %0d is %f from the true E %f, bound %f",
          row,
          col,
          seen.e,
          difference,
          fixed_to_real(
              line.e_true
          ),
          bound
          ));
    difference = magnitude(real'(seen.f) - fixed_to_real(line.f_true));
    bound = fixed_to_real(line.bound_f);
    if (difference > worst_shower_f) worst_shower_f = difference;
    check(difference <= bound, $sformatf(
          "row %0d col %0d: F %0d is %f from the true F %f, bound %f",
          row,
          col,
          seen.f,
          difference,
          fixed_to_real(
              line.f_true
          ),
          bound
          ));
  endfunction

  // control side: one transfer at a time, held like the control unit holds it
  task automatic pulse_clear();
    fork
      begin
        step();
        ctrl_solver_stage_write = 1'b0;
        ctrl_solver_commit = 1'b0;
      end
    join_none
  endtask

  // after the inputs of the cycle settle and before the model steps
  task automatic look();
    @(posedge clk);
    #2;
  endtask

  task automatic apb_wait_turn();
    step();
    #1;
    if (pending_model && !copy_this_cycle()) begin
      while (!copy_next_expected()) look();
    end
    step();
  endtask

  task automatic stage_write(input int tower, input int word, input logic [APB_DATA_W-1:0] data);
    apb_wait_turn();
    ctrl_solver_stage_write = 1'b1;
    ctrl_solver_stage_tower = stage_address(tower);
    ctrl_solver_stage_word  = stage_word_e'(word);
    ctrl_solver_stage_wdata = data;
    pulse_clear();
  endtask

  task automatic commit();
    apb_wait_turn();
    ctrl_solver_commit = 1'b1;
    pulse_clear();
  endtask

  // reserved bits carry noise, which the staging copy must drop
  task automatic stage_tower(input int tower, input coef_t coef);
    logic [APB_DATA_W-1:0] noise;
    for (int word = 0; word < 3; word++) begin
      noise = $urandom;
      if (word == int'(STAGE_WORD_PED)) noise &= 32'hFC00_FC00;
      else noise &= 32'hC000_C000;
      stage_write(tower, word, staging_word(coef, word) | noise);
    end
  endtask

  task automatic stage_random_set();
    for (int tower = 0; tower < NUM_TOWERS; tower++) stage_tower(tower, sensitive_coef());
  endtask

  task automatic idle_cycles(input int count);
    repeat (count) step();
  endtask

  task automatic wait_ticks(input int count);
    int target;
    target = ticks_done + count;
    while (ticks_done < target) step();
  endtask

  task automatic wait_row(input int row);
    do look(); while (!row_is(row));
  endtask

  task automatic drain();
    auto_ticks = 1'b0;
    while (tick_queue.size() > 0) step();
    idle_cycles(NUM_ROWS + SOLVER_DELAY + MAX_GAP + 4);
  endtask

  // numeric vectors, one set at a time, staged and committed out of run
  task automatic run_vectors(input string name);
    int sets;
    int ticks;
    int first_tick;
    int seq;
    for (int index = 0; index < META_WORDS; index++) meta_memory[index] = '0;
    $readmemh({vector_dir, "/", name, "_meta.hex"}, meta_memory);
    if (meta_memory[0] !== VECTOR_MAGIC) begin
      fail($sformatf("no vectors in %s/%s_meta.hex", vector_dir, name));
      return;
    end
    $readmemh({vector_dir, "/", name, "_coef.hex"}, coef_memory);
    $readmemh({vector_dir, "/", name, "_ticks.hex"}, tick_memory);
    sets  = int'(meta_memory[1]);
    ticks = int'(meta_memory[2]);
    if (sets < 1 || sets > MAX_SETS || ticks < 1 || ticks > MAX_TICKS) begin
      fail($sformatf("vector size out of range: %0d sets, %0d ticks", sets, ticks));
      return;
    end
    first_tick = 0;
    for (int set_index = 0; set_index < sets; set_index++) begin
      rx_solver_state = ALIGN_IDLE;
      for (int tower = 0; tower < NUM_TOWERS; tower++) begin
        stage_tower(tower, coef_t'(coef_memory[set_index*NUM_TOWERS+tower]));
      end
      commit();
      idle_cycles(3);
      rx_solver_state = ALIGN_RUN;
      gap_percent = 30;
      while (first_tick < ticks && int'(meta_memory[3+first_tick]) == set_index) begin
        seq = plan_tick(first_tick);
        tick_queue.push_back(seq);
        first_tick++;
      end
      drain();
    end
    check(first_tick == ticks, "vector ticks left over after the last set");
    $display("vectors %s: %0d towers, worst |E - double| %f, worst |F - double| %f", name,
             vector_count, worst_e_ref, worst_f_ref);
    if (worst_shower_e > 0.0 || worst_shower_ratio > 0.0) begin
      $display("showers: worst |E - true E| %f, worst |F - true F| %f, worst share of the bound %f",
               worst_shower_e, worst_shower_f, worst_shower_ratio);
    end
    check(vector_count == ticks * NUM_TOWERS, $sformatf(
          "%0d towers checked against the vectors, expected %0d", vector_count, ticks * NUM_TOWERS
          ));
  endtask

  task automatic configure_and_run();
    rx_solver_state = ALIGN_IDLE;
    stage_random_set();
    commit();
    idle_cycles(3);
    rx_solver_state = ALIGN_RUN;
    auto_ticks = 1'b1;
  endtask

  // zero towers and a clear configured bit until the first commit
  task automatic test_unconfigured();
    rx_solver_state = ALIGN_RUN;
    sensitive_raw = 1'b0;
    random_records = 1'b1;
    gap_percent = 10;
    auto_ticks = 1'b1;
    wait_ticks(4);
    stage_random_set();
    wait_ticks(2);
    sensitive_raw = 1'b1;
    commit();
    wait_ticks(4);
    drain();
    check(copy_count == 1, $sformatf("%0d copies, expected 1", copy_count));
  endtask

  // commit out of run, in a stretch gap, and the epoch wrap
  task automatic test_commit_idle();
    configure_and_run();
    wait_ticks(3);
    for (int tower = 0; tower < NUM_TOWERS; tower++) stage_tower(tower, sensitive_coef());
    drain();
    commit();
    idle_cycles(2);
    rx_solver_state = ALIGN_RUN;
    auto_ticks = 1'b1;
    wait_ticks(3);

    // the last tick's rows are still in the pipe when the set changes
    for (int tower = 0; tower < NUM_TOWERS; tower += 5) stage_tower(tower, sensitive_coef());
    auto_ticks = 1'b0;
    while (tick_queue.size() > 0) step();
    wait_row(NUM_ROWS - 1);
    step();
    rx_solver_state = ALIGN_IDLE;
    commit();
    idle_cycles(SOLVER_DELAY + NUM_ROWS);

    // a request in a stretch gap waits for the next tick's last row
    rx_solver_state = ALIGN_RUN;
    for (int round = 0; round < 6; round++) begin
      for (int tower = 0; tower < NUM_TOWERS; tower += 7)
      stage_tower((tower + round) % NUM_TOWERS, sensitive_coef());
      tick_queue.push_back(plan_tick(-1));
      plan_gap[next_seq-1] = MAX_GAP;
      tick_queue.push_back(plan_tick(-1));
      tick_queue.push_back(plan_tick(-1));
      wait_row(NUM_ROWS - 1);
      repeat (round + 1) look();
      commit();
      drain();
    end

    // epoch wrap, back-to-back requests out of run
    rx_solver_state = ALIGN_IDLE;
    repeat (2 * (1 << EPOCH_W) + 3) commit();
    idle_cycles(4);
    rx_solver_state = ALIGN_RUN;
    auto_ticks = 1'b1;
    wait_ticks(2);
    drain();
    check(copy_count == 2 * (1 << EPOCH_W) + 12, $sformatf("%0d copies", copy_count));
  endtask

  // commits under full traffic at every offset in the tick, with held writes and requests
  task automatic test_commit_run();
    int offset;
    configure_and_run();
    gap_percent = 15;
    for (int round = 0; round < 40; round++) begin
      for (int col = 0; col < NUM_COLS; col++) begin
        stage_tower((NUM_ROWS - 2) * NUM_COLS + col, sensitive_coef());
        stage_tower((NUM_ROWS - 1) * NUM_COLS + col, sensitive_coef());
        stage_tower(col, sensitive_coef());
      end
      stage_tower($urandom_range(NUM_TOWERS - 1, 0), sensitive_coef());
      offset = round % 20;
      wait_row(0);
      repeat (offset) look();
      commit();

      // these wait for the copy cycle and land in staging only
      case (round % 4)
        1:
        stage_tower((NUM_ROWS - 1) * NUM_COLS + $urandom_range(NUM_COLS - 1, 0), sensitive_coef());
        2: begin
          stage_write($urandom_range(NUM_COLS - 1, 0), $urandom_range(2, 0), $urandom);
          commit();
        end
        3: commit();
        default: ;
      endcase
    end
    wait_ticks(3);
    drain();
    check(sense_total > 0, "no boundary tower was measured");
    if (sense_total > 0) begin
      $display("boundary towers that reveal a mixed set: %0d of %0d", sense_unique, sense_total);
      check(sense_unique * 10 >= sense_total * 9,
            "bench: commit stimulus cannot reveal a mixed set");
    end
  endtask

  // failing lanes zero for the whole tick, the record carried with the rows
  task automatic test_verdict();
    random_records = 1'b1;
    sensitive_raw = 1'b0;
    gap_percent = 25;
    configure_and_run();
    wait_ticks(200);
    drain();
  endtask

  // every staging word read back, then used
  task automatic test_readback();
    rx_solver_state = ALIGN_IDLE;
    for (int tower = 0; tower < NUM_TOWERS; tower++) begin
      for (int word = 0; word < 3; word++) stage_write(tower, word, $urandom);
    end
    sweep_reads = 1'b1;
    for (int tower = 0; tower < NUM_TOWERS; tower++) begin
      for (int word = 0; word < 3; word++) begin
        sweep_tower = tower;
        sweep_word  = word;
        step();
      end
    end
    step();
    sweep_reads   = 1'b0;
    sensitive_raw = 1'b0;
    commit();
    idle_cycles(3);
    rx_solver_state = ALIGN_RUN;
    auto_ticks = 1'b1;
    wait_ticks(4);
    drain();
  endtask

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog: the test did not finish");
    finish_test();
  end

  function automatic void finish_test();
    if (check_count == 0) fail("no checks were made");
    $display("%0d checks, %0d errors", check_count, error_count);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endfunction

  initial begin
    rst_n = 1'b0;
    rx_solver_state = ALIGN_IDLE;
    ctrl_solver_stage_write = 1'b0;
    ctrl_solver_stage_tower = '0;
    ctrl_solver_stage_word = STAGE_WORD_A;
    ctrl_solver_stage_wdata = '0;
    ctrl_solver_commit = 1'b0;
    for (int tower = 0; tower < NUM_TOWERS; tower++) begin
      staging_known[tower] = 3'b000;
      active_known[tower]  = 3'b000;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/vectors";
    idle_cycles(4);
    rst_n = 1'b1;
    idle_cycles(4);
    case (test_name)
      "solver_corner", "solver_random", "solver_negative", "solver_clamp", "solver_sat", "solver_shower":
      run_vectors(test_name);
      "solver_unconfigured": test_unconfigured();
      "solver_commit_idle": test_commit_idle();
      "solver_commit_run": test_commit_run();
      "solver_verdict": test_verdict();
      "solver_readback": test_readback();
      default: fail($sformatf("unknown test '%s'", test_name));
    endcase
    drain();
    check(expected_rows.size() == 0, "rows still expected at the end");
    finish_test();
  end

endmodule
