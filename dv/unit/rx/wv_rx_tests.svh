function automatic logic [TICK_W-1:0] random_tick();
  return TICK_W'($urandom);
endfunction

task automatic begin_lanes(int skews[NUM_LANES]);
  start_lanes(skews, random_tick());
  apply_reset($urandom_range(6, 2));
endtask

function automatic void random_skews(ref int skews[NUM_LANES], input int spread);
  foreach (skews[k]) skews[k] = $urandom_range(spread, 0);
endfunction

function automatic void count_lane_failures(output int failures);
  failures = model.n_lane_fail;
endfunction

localparam int NO_TICK = 1 << 20;
localparam int MAX_TICKS = 128;

// a row read in cycle r is seen one cycle later, and t of its tick is r + 13
localparam longint ROW0_TO_T = 12;

// outcome of a case in the receiver's records, worked out from the rules, by tick after the
// origin. Every tick before the origin passes. A tick with a read lane is read with t read_late
// cycles after that lane's word 15, any other tick read_late cycles after the last word 15 of the
// lanes that delivered it.
typedef struct {
  logic [TICK_W-1:0] origin;
  logic [NUM_LANES-1:0] fail[MAX_TICKS];
  logic [NUM_LANES-1:0] out[MAX_TICKS];
  int read_lane[MAX_TICKS];
  int read_late[MAX_TICKS];
  logic [MAX_TICKS-1:0] skipped;
  logic [MAX_TICKS-1:0] stretched;
  int slips[NUM_LANES];
  int crcs[NUM_LANES];
  int last;
} outcome_t;

typedef struct {
  int records;
  int unsigned slips[NUM_LANES];
  int unsigned crcs[NUM_LANES];
  int lates;
  int moves;
  int stretches;
} mark_t;

function automatic outcome_t all_pass(logic [TICK_W-1:0] origin, int last);
  outcome_t want;
  want.origin = origin;
  for (int i = 0; i < MAX_TICKS; i++) begin
    want.fail[i] = '0;
    want.out[i] = '0;
    want.read_lane[i] = -1;
    want.read_late[i] = 0;
  end
  want.skipped = '0;
  want.stretched = '0;
  foreach (want.slips[k]) begin
    want.slips[k] = 0;
    want.crcs[k]  = 0;
  end
  want.last = last;
  return want;
endfunction

// the lane slips in tick from and is out of sync up to tick to
function automatic void slip_out(inout outcome_t want, input int lane, int from, int to);
  for (int i = from; i < to && i < MAX_TICKS; i++) begin
    want.fail[i][lane] = 1'b1;
    want.out[i][lane]  = i > from;
  end
  want.slips[lane]++;
endfunction

// disabled or searching from tick from up to tick to
function automatic void out_of_sync(inout outcome_t want, input int lane, int from, int to);
  for (int i = from; i < to && i < MAX_TICKS; i++) begin
    want.fail[i][lane] = 1'b1;
    want.out[i][lane]  = 1'b1;
  end
endfunction

function automatic void crc_fail(inout outcome_t want, input int lane, int tick);
  want.fail[tick][lane] = 1'b1;
  want.crcs[lane]++;
endfunction

function automatic void late_reads(inout outcome_t want, input int from, int to, int late);
  for (int i = from; i < to; i++) want.read_late[i] = late;
endfunction

function automatic void read_on(inout outcome_t want, input int lane, int from, int to);
  for (int i = from; i < to; i++) want.read_lane[i] = lane;
endfunction

function automatic mark_t mark_now();
  mark_t mark;
  mark.records = dut_records.size();
  mark.slips = dut_slips;
  mark.crcs = dut_crcs;
  mark.lates = model.late_sizes.size();
  mark.moves = model.move_sizes.size();
  mark.stretches = model.stretch_sizes.size();
  return mark;
endfunction

// lanes at the given skews from a random first tick, running with every lane passing
task automatic start_case(int skews[NUM_LANES], output logic [TICK_W-1:0] first_tick,
                          input int ticks = 4);
  int latest = 0;
  int failures;
  first_tick = random_tick();
  start_lanes(skews, first_tick);
  apply_reset($urandom_range(6, 2));
  wait_run();
  foreach (skews[k]) if (skews[k] > skews[latest]) latest = k;
  for (int k = 0; k < NUM_LANES; k++) expect_delay(k, 1 + skews[latest] - skews[k]);
  failures = model.n_lane_fail;
  run_ticks(ticks);
  if (model.n_lane_fail != failures) fail("model failed a lane before the case");
endtask

// until the model reads row 0 of the given tick
task automatic run_to_tick(logic [TICK_W-1:0] tick);
  longint limit = cycle + FRAME_CYCLES * 40;
  while (!(model.row >= 0 && model.tick_counted == tick) && cycle < limit) run_to_row0();
  if (model.row < 0 || model.tick_counted != tick)
    fail($sformatf("the model never read tick %0d", tick));
endtask

task automatic run_to_last(outcome_t want, mark_t mark);
  longint limit = cycle + FRAME_CYCLES * (want.last + 48);
  while (cycle < limit && !(dut_records.size() > mark.records
                            && signed16(dut_records[$].tick - want.origin) >= want.last))
    run_ticks(1);
endtask

// t of a record against the word 15 of its read lane, or of the lanes that delivered it
function automatic void check_read_point(int i, int lane, int late);
  tick_rec_t record = dut_records[i];
  longint t = dut_record_row0[i] + ROW0_TO_T;
  longint last_end = -1;
  for (int k = 0; k < NUM_LANES; k++) begin
    if (record.lane_fail[k]) continue;
    if (!frame_end_cycle[k].exists(record.tick))
      fail($sformatf("lane %0d passes tick %0d, whose word 15 it never sent", k, record.tick),
           1'b1);
    else if (frame_end_cycle[k][record.tick] > last_end) last_end = frame_end_cycle[k][record.tick];
  end
  if (last_end > t)
    fail($sformatf("tick %0d read with t in cycle %0d before a word 15 in cycle %0d", record.tick,
                   t, last_end), 1'b1);
  if (lane >= 0) begin
    longint lane_end = frame_end_cycle[lane].exists(record.tick) ?
        frame_end_cycle[lane][record.tick] : -1;
    if (lane_end < 0 || t - lane_end != late)
      fail($sformatf(
           "tick %0d read with t in cycle %0d, lane %0d sent its word 15 in %0d, wanted %0d after",
           record.tick, t, lane, lane_end, late), 1'b1);
  end else if (last_end >= 0 && t - last_end != late) begin
    fail($sformatf("tick %0d read with t %0d cycles after the last word 15 delivered, wanted %0d",
                   record.tick, t - last_end, late), 1'b1);
  end
endfunction

function automatic void check_outcome(outcome_t want, mark_t mark);
  if (dut_records.size() <= mark.records
      || signed16(dut_records[mark.records].tick - want.origin) >= 0
      || signed16(dut_records[$].tick - want.origin) < want.last)
    fail($sformatf("no records from before tick %0d to tick %0d", want.origin,
                   want.origin + TICK_W'(want.last)), 1'b1);
  for (int i = mark.records; i < dut_records.size(); i++) begin
    tick_rec_t record = dut_records[i];
    int offset = signed16(record.tick - want.origin);
    bit after_skip = offset > 0 && offset <= MAX_TICKS && want.skipped[offset-1];
    logic [NUM_LANES-1:0] want_fail = '0;
    logic [NUM_LANES-1:0] want_out = '0;
    if (offset >= MAX_TICKS) begin
      fail($sformatf("record of tick %0d is past the case", record.tick), 1'b1);
      continue;
    end
    if (offset >= 0) begin
      want_fail = want.fail[offset];
      want_out  = want.out[offset];
    end
    if (i > mark.records
        && signed16(record.tick - dut_records[i-1].tick) != (after_skip ? 2 : 1))
      fail($sformatf("record of tick %0d follows tick %0d", record.tick, dut_records[i-1].tick),
           1'b1);
    if (offset >= 0 && want.skipped[offset])
      fail($sformatf("tick %0d was read, not skipped", record.tick), 1'b1);
    if (record.moved != after_skip)
      fail($sformatf("record of tick %0d has moved %b", record.tick, record.moved), 1'b1);
    if (record.stretched != (offset >= 0 && want.stretched[offset]))
      fail($sformatf("record of tick %0d has stretched %b", record.tick, record.stretched), 1'b1);
    if (record.lane_fail != want_fail || record.out_of_sync != want_out)
      fail($sformatf("record of tick %0d fails %b, out of sync %b, wanted %b and %b", record.tick,
                     record.lane_fail, record.out_of_sync, want_fail, want_out), 1'b1);
    if (offset >= 0) check_read_point(i, want.read_lane[offset], want.read_late[offset]);
    else check_read_point(i, -1, 0);
  end
  for (int k = 0; k < NUM_LANES; k++) begin
    if (dut_slips[k] - mark.slips[k] != want.slips[k])
      fail($sformatf("lane %0d slipped %0d times, wanted %0d", k, dut_slips[k] - mark.slips[k],
                     want.slips[k]), 1'b1);
    if (dut_crcs[k] - mark.crcs[k] != want.crcs[k])
      fail($sformatf("lane %0d counted %0d CRC errors, wanted %0d", k, dut_crcs[k] - mark.crcs[k],
                     want.crcs[k]), 1'b1);
  end
endfunction

function automatic string ints_text(int values[$], int from);
  string text = "";
  for (int i = from; i < values.size(); i++) text = {text, $sformatf(" %0d", values[i])};
  return text;
endfunction

// the model's skips and stretches since the mark, by size, and the lateness of every late lane
// it judged
function automatic void check_model(mark_t mark, int moves[$], int stretches[$], int lates[$]);
  if (ints_text(model.move_sizes, mark.moves) != ints_text(moves, 0))
    fail($sformatf("model skipped with surplus%s, wanted%s", ints_text(model.move_sizes,
                   mark.moves), ints_text(moves, 0)), 1'b1);
  if (ints_text(model.stretch_sizes, mark.stretches) != ints_text(stretches, 0))
    fail($sformatf("model stretched by%s, wanted%s", ints_text(model.stretch_sizes,
                   mark.stretches), ints_text(stretches, 0)), 1'b1);
  if (ints_text(model.late_sizes, mark.lates) != ints_text(lates, 0))
    fail($sformatf("model judged lateness%s, wanted%s", ints_text(model.late_sizes, mark.lates),
                   ints_text(lates, 0)), 1'b1);
endfunction

// surplus of the held lanes without the given lane at read delay 1
function automatic int surplus_without(int lane, int skews[NUM_LANES]);
  int surplus = MAX_READ_DELAY;
  for (int k = 0; k < NUM_LANES; k++)
    if (k != lane && skews[lane] - skews[k] < surplus) surplus = skews[lane] - skews[k];
  return surplus;
endfunction

task automatic test_static_skew();
  int skews[NUM_LANES];
  repeat (4) begin
    int failures_before;
    random_skews(skews, 8);
    begin_lanes(skews);
    wait_run();
    failures_before = model.n_lane_fail;
    run_ticks(20);
    if (model.n_lane_fail != failures_before)
      fail($sformatf("the model failed lanes with static skews %p", skews));
  end
endtask

// every lane late and early by 1 to 8 against the others
task automatic test_skew_sweep();
  int skews[NUM_LANES];
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    for (int skew = 1; skew <= 8; skew++) begin
      for (int late = 0; late < 2; late++) begin
        foreach (skews[k]) skews[k] = late ? 0 : skew;
        skews[lane] = late ? skew : 0;
        begin_lanes(skews);
        wait_run();
        run_ticks(4);
        for (int k = 0; k < NUM_LANES; k++) begin
          int want = (k == lane) == (late == 1) ? 1 : 1 + skew;
          if (!model.in_sync[k] || model.delay[k] != want)
            fail($sformatf("model placed lane %0d at delay %0d, wanted %0d", k, model.delay[k], want
                 ));
        end
      end
    end
  end
endtask

// lanes that never stay out of range: refused every tick, never joined, no stretch or slip
task automatic expect_refused(int lane, int ticks);
  int skews_before = model.n_skew;
  int slips_before = model.n_slip;
  int stretches_before = model.n_stretch;
  int moves_before = model.n_move;
  for (int tick = 0; tick < ticks; tick++) begin
    run_ticks(1);
    if (model.in_sync[lane]) fail($sformatf("model has lane %0d in sync", lane));
  end
  expect_at_least("skew error", model.n_skew - skews_before, ticks - 2);
  if (model.n_skew - skews_before > ticks) fail("model refused a lane twice in a tick");
  if (model.n_slip != slips_before) fail("model slipped");
  if (model.n_stretch != stretches_before || model.n_move != moves_before)
    fail("model moved the read point");
endtask

// a spread of 9 at start-up, late and early: the largest set wins and the other lane is refused
task automatic test_skew_nine();
  int skews[NUM_LANES] = '{0, 4, 4, 4, 4, 4, 4, 9};
  begin_lanes(skews);
  wait_run();
  run_ticks(2);
  expect_refused(7, 16);
  skews = '{0, 9, 9, 9, 9, 9, 9, 9};
  begin_lanes(skews);
  wait_run();
  run_ticks(2);
  expect_refused(0, 16);
endtask

// a running lane that drops 9 to 15 cycles behind or ahead of the others is refused every tick
task automatic test_skew_nine_late();
  int skews[NUM_LANES] = '{0, 0, 0, 0, 0, 0, 0, 0};
  int distances[4] = '{9, 12, 15, 7};
  foreach (distances[i]) begin
    frame_mods_t mods = no_mods();
    begin_lanes(skews);
    wait_run();
    run_ticks(2);
    mods.idle_before = distances[i];
    mods.jump = distances[i] == 7 ? 1 : 0;
    set_mods(5, future_frame(), mods);
    wait_slip(5);
    run_ticks(1);
    // 7 idle cycles and a skipped tick number put lane 5 nine cycles early
    expect_refused(5, 20);
  end
endtask

task automatic inject_random(int frame, int kinds);
  int lane = $urandom_range(NUM_LANES - 1, 0);
  frame_mods_t mods = no_mods();
  case ($urandom_range(
      kinds - 1, 0
  ))
    0: mods.crc_flip = 1'b1;
    1: mods.lane_id_xor = 4'($urandom_range(15, 1));
    2: begin
      mods.index_word  = $urandom_range(15, 0);
      mods.index_value = 4'($urandom_range(15, 1));
      if (mods.index_value == 4'(mods.index_word)) mods.index_value = mods.index_value ^ 4'h8;
      if (mods.index_value == 4'h0) mods.index_value = 4'h1;
    end
    3: mods.glitch = 16'($urandom_range(65535, 1));
    default: mods.drop_from = $urandom_range(15, 0);
  endcase
  set_mods(lane, frame, mods);
endtask

task automatic test_crc_error();
  int skews[NUM_LANES];
  random_skews(skews, 8);
  begin_lanes(skews);
  wait_run();
  repeat (20) begin
    frame_mods_t mods = no_mods();
    mods.crc_flip = 1'b1;
    set_mods($urandom_range(NUM_LANES - 1, 0), future_frame(), mods);
    run_ticks(2);
  end
  run_ticks(3);
  expect_at_least("CRC error", model.n_crc, 15);
  if (model.n_slip != 0) fail("model slipped on CRC errors");
endtask

task automatic test_framing_error();
  int skews[NUM_LANES];
  random_skews(skews, 7);
  begin_lanes(skews);
  wait_run();
  repeat (24) begin
    inject_random(future_frame(), 3);
    run_ticks(3);
  end
  run_ticks(3);
  expect_at_least("framing error", model.n_framing, 5);
  expect_at_least("slip", model.n_slip, 2);
  expect_at_least("rejoin", model.n_rejoin, 2);
endtask

task automatic test_valid_drop();
  int skews[NUM_LANES];
  random_skews(skews, 7);
  begin_lanes(skews);
  wait_run();
  repeat (16) begin
    frame_mods_t mods = no_mods();
    mods.drop_from = $urandom_range(15, 1);
    set_mods($urandom_range(NUM_LANES - 1, 0), future_frame(), mods);
    run_ticks(4);
  end
  run_ticks(3);
  expect_at_least("slip", model.n_slip, 12);
  expect_at_least("rejoin", model.n_rejoin, 12);
endtask

// a one-cycle gap is absorbed by a lane with slack, and moves the read-point lane
task automatic test_gap();
  int skews[NUM_LANES] = '{0, 3, 3, 3, 3, 3, 3, 3};
  frame_mods_t mods = no_mods();
  begin_lanes(skews);
  wait_run();
  run_ticks(2);
  mods.gap_word   = 7;
  mods.gap_length = 1;
  set_mods(0, future_frame(), mods);
  run_ticks(5);
  if (model.n_slip != 0) fail("model slipped on a gap with slack");
  expect_delay(0, 3);

  // lane 5 fails the tick of the gap, and its frame of that tick makes it ready late by 1 at the
  // next decision
  mods.gap_word = 9;
  set_mods(5, future_frame(), mods);
  wait_slip(5);
  run_ticks(2);
  if (model.n_slip != 1) fail($sformatf("model slipped %0d times, wanted once", model.n_slip));
  if (model.n_move != 0) fail("model skipped a tick");
  if (model.n_stretch != 1 || model.stretch_sizes[$] != 1) fail("model did not stretch once by 1");
  expect_delay(5, 1);
  expect_delay(0, 4);
  for (int k = 1; k < NUM_LANES; k++) if (k != 5) expect_delay(k, 2);
endtask

task automatic test_dead_lane();
  int skews[NUM_LANES];
  int lane = $urandom_range(NUM_LANES - 1, 0);
  random_skews(skews, 7);
  start_lanes(skews, random_tick());
  tx[lane].dead = 1'b1;
  apply_reset(3);
  wait_run();
  run_ticks(10);
  if (model.in_sync[lane]) fail("model has the dead lane in sync");
  tx[lane].dead = 1'b0;
  run_ticks(22);
  expect_at_least("rejoin", model.n_rejoin, 1);
  if (!model.in_sync[lane]) fail("model did not rejoin the lane");
  if (read_point_lane() < 0) fail("no lane in sync has read delay 1");
endtask

// skews with one latest lane, the given distance ahead of the next latest
function automatic void one_latest(ref int skews[NUM_LANES], input int lane, int distance);
  foreach (skews[k]) skews[k] = $urandom_range(8 - distance, 0);
  skews[lane] = 8;
  skews[(lane + 1) % NUM_LANES] = 8 - distance;
endfunction

// the read point moves back onto the latest lane left. The lane that returns was out of sync in
// the ticks before, so it waits for a run of 16 good frames and then joins by a stretch.
task automatic test_read_point_dies();
  for (int distance = 1; distance <= 8; distance++) begin
    int skews[NUM_LANES];
    int lane = $urandom_range(NUM_LANES - 1, 0);
    int moves;
    int stretches;
    int waits;
    one_latest(skews, lane, distance);
    begin_lanes(skews);
    wait_run();
    run_ticks(3);
    if (read_point_lane() != lane) fail($sformatf("lane %0d is not the read point", lane));
    moves = model.n_move;
    stretches = model.n_stretch;
    tx[lane].dead = 1'b1;
    run_ticks(4);
    if (model.n_move != moves + 1 || model.move_sizes[$] != distance)
      fail($sformatf("model did not skip once with surplus %0d", distance));
    if (read_point_lane() < 0) fail("no lane in sync has read delay 1 after the skip");
    run_ticks(6);
    waits = model.n_wait;
    tx[lane].dead = 1'b0;
    run_ticks(14);
    if (model.n_stretch != stretches) fail("model took the lane back before a run of 16");
    expect_out(lane);
    expect_at_least("wait", model.n_wait - waits, 10);
    run_ticks(8);
    if (model.n_stretch != stretches + 1 || model.stretch_sizes[$] != distance)
      fail($sformatf("model did not stretch once by %0d when the lane returned", distance));
    expect_delay(lane, 1);
  end
endtask

task automatic test_late_rejoin();
  for (int late = 1; late <= 8; late++) begin
    int skews[NUM_LANES];
    int lane;
    int stretches;
    int moves;
    int slips;
    frame_mods_t mods = no_mods();
    random_skews(skews, 8 - late);
    begin_lanes(skews);
    wait_run();
    run_ticks(3);
    lane = read_point_lane();
    stretches = model.n_stretch;
    moves = model.n_move;
    slips = model.n_slip;
    mods.idle_before = late;
    set_mods(lane, future_frame(), mods);

    // the frame of the tick that the lane fails makes it ready late at the next decision, and it
    // was in sync in that tick, so it is taken back at once
    wait_slip(lane);
    run_ticks(2);
    if (model.n_slip != slips + 1) fail("model slipped another lane");
    if (model.n_move != moves) fail("model skipped a tick");
    if (model.n_stretch != stretches + 1 || model.stretch_sizes[$] != late)
      fail($sformatf("model did not stretch once by %0d", late));
    expect_delay(lane, 1);
  end
endtask

// the late lane would push the earliest lane past a read delay of 9, then comes back a tick later
task automatic test_beyond_window();
  int skews[NUM_LANES] = '{0, 3, 3, 3, 3, 3, 3, 3};
  frame_mods_t mods = no_mods();
  int frame;
  begin_lanes(skews);
  wait_run();
  run_ticks(3);
  frame = future_frame();
  mods.idle_before = 6;
  set_mods(5, frame, mods);
  run_ticks(8);
  expect_at_least("skew error", model.n_skew, 4);
  if (model.n_stretch != 0) fail("model stretched");
  mods.idle_before = 10;
  mods.jump = 1;
  set_mods(5, future_frame(), mods);
  run_ticks(6);
  if (!model.in_sync[5]) fail("model did not rejoin lane 5");
endtask

// review case A: lane 7 is a tick ahead at start-up
task automatic test_align_ahead();
  int skews[NUM_LANES];
  logic [TICK_W-1:0] first = random_tick();
  random_skews(skews, 4);
  start_lanes(skews, first);
  tx[7] = new(7, first + 1'b1, skews[7]);
  apply_reset(3);
  wait_run();
  if (model.insync_start[7]) fail("model started with lane 7");
  run_ticks(1);
  expect_refused(7, 12);
endtask

task automatic jump_lanes(logic [NUM_LANES-1:0] lanes, int jump);
  int frame = future_frame();
  for (int k = 0; k < NUM_LANES; k++) begin
    if (lanes[k]) begin
      frame_mods_t mods = no_mods();
      mods.jump = jump;
      set_mods(k, frame, mods);
    end
  end
endtask

// review case B: every lane jumps from N to N+2
task automatic test_jump_all();
  int skews[NUM_LANES];
  random_skews(skews, 8);
  begin_lanes(skews);
  wait_run();
  run_ticks(4);
  jump_lanes('1, 1);
  run_ticks(8);
  if (model.n_adopt != 1) fail($sformatf("model adopted %0d times", model.n_adopt));
  if (model.n_slip != 0) fail("model slipped");
endtask

// review case C: seven lanes jump and lane 0 does not
task automatic test_jump_seven();
  int skews[NUM_LANES];
  random_skews(skews, 8);
  begin_lanes(skews);
  wait_run();
  run_ticks(4);
  jump_lanes(8'hFE, 1);
  run_ticks(8);
  expect_at_least("adoption", model.n_adopt, 1);
  expect_at_least("slip", model.n_slip, 1);
endtask

// four against four is no strict majority
task automatic test_majority_tie();
  int skews[NUM_LANES];
  random_skews(skews, 7);
  begin_lanes(skews);
  wait_run();
  run_ticks(4);
  jump_lanes(8'h0F, 1);
  run_ticks(8);
  if (model.n_adopt != 0) fail("model adopted");
  expect_at_least("slip", model.n_slip, 4);
endtask

// with every lane gone the read point stays. One lane that returns at its old phase joins as an
// early lane and sets the tick number alone by adoption, and one that returns with other tick
// numbers sends the aligner back to start-up without a skew error.
task automatic test_lone_rejoin();
  int skews[NUM_LANES];
  int latest = 0;
  int restarts;
  int refusals;
  int adoptions;
  int slips;
  int skips;
  longint limit;
  frame_mods_t mods = no_mods();

  random_skews(skews, 7);
  foreach (skews[k]) if (skews[k] > skews[latest]) latest = k;
  begin_lanes(skews);
  wait_run();
  run_ticks(3);
  for (int k = 0; k < NUM_LANES; k++) tx[k].dead = 1'b1;
  run_ticks(4);
  restarts = model.n_restart;
  refusals = model.n_skew;
  adoptions = model.n_adopt;
  mods.jump = 5;
  set_mods(2, future_frame() + 2, mods);
  tx[2].dead = 1'b0;
  wait_join(2);
  if (model.n_restart != restarts) fail("model went back to start-up for an early lane");
  expect_delay(2, 1 + skews[latest] - skews[2]);
  slips = model.n_slip;
  skips = model.n_move;
  run_ticks(6);
  if (model.n_adopt != adoptions + 1)
    fail($sformatf("model adopted %0d times, wanted once", model.n_adopt - adoptions));
  if (model.n_slip != slips) fail("model slipped lane 2 at the jump");

  // the lone held lane has a surplus of its read delay less one, so three decisions skip a tick
  if (model.n_move != skips + (skews[2] == skews[latest] ? 0 : 1))
    fail($sformatf("model skipped %0d times with lane 2 alone", model.n_move - skips));
  expect_delay(2, 1);
  if (model.n_skew != refusals) fail("model refused a lane");

  // the others carry tick numbers five behind lane 2 and are refused
  for (int k = 0; k < NUM_LANES; k++) tx[k].dead = 1'b0;
  run_ticks(6);
  expect_at_least("skew error", model.n_skew - refusals, 6);
  expect_out(0);

  // lane 2 jumps while every lane is gone, so it is out of range when it returns
  begin_lanes(skews);
  wait_run();
  run_ticks(3);
  for (int k = 0; k < NUM_LANES; k++) tx[k].dead = 1'b1;
  mods.jump = 5;
  set_mods(2, future_frame(), mods);
  run_ticks(4);
  restarts = model.n_restart;
  refusals = model.n_skew;
  tx[2].dead = 1'b0;
  limit = cycle + FRAME_CYCLES * 8;
  while (model.n_restart == restarts && cycle < limit) step();
  if (model.n_restart != restarts + 1) fail("model did not go back to start-up");
  wait_idle();
  if (model.n_skew != refusals) fail("model counted a skew error at the return to start-up");
  wait_run();
  run_ticks(2);
  expect_delay(2, 1);
  for (int k = 0; k < NUM_LANES; k++) tx[k].dead = 1'b0;
  run_ticks(6);
  expect_at_least("skew error", model.n_skew - refusals, 6);
  expect_out(0);
endtask

task automatic wait_idle();
  longint limit = cycle + 40;
  while (model.state != ALIGN_IDLE && cycle < limit) step();
  if (model.state != ALIGN_IDLE) fail("model did not return to idle");
endtask

// realign goes back to idle after the tick in flight, and the lanes may come back with new skews
task automatic test_realign();
  int skews[NUM_LANES];
  random_skews(skews, 8);
  begin_lanes(skews);
  wait_run();
  run_ticks(5);
  to_mid_tick();
  realign_request = 1'b1;
  wait_idle();
  wait_run();
  run_ticks(6);

  to_mid_tick();
  realign_request = 1'b1;
  wait_idle();
  for (int k = 0; k < NUM_LANES; k++) begin
    frame_mods_t mods = no_mods();
    tx[k].dead = 1'b1;
    mods.idle_before = $urandom_range(4, 0);
    set_mods(k, future_frame(), mods);
  end
  run(48);
  for (int k = 0; k < NUM_LANES; k++) tx[k].dead = 1'b0;
  wait_run();
  run_ticks(6);
  expect_at_least("start-up", model.n_starts, 3);
endtask

task automatic test_lane_enable();
  int skews[NUM_LANES];
  int lane = $urandom_range(NUM_LANES - 1, 0);
  int other = (lane + 2) % NUM_LANES;
  int distance = $urandom_range(7, 1);
  logic [TICK_W-1:0] first_tick;
  frame_mods_t mods = no_mods();
  outcome_t want;
  mark_t mark;
  int moves[$];
  int stretches[$];
  int lates[$];

  // no lane at skew 0, so the read-point lane can return one cycle later than before
  one_latest(skews, lane, distance);
  foreach (skews[k]) if (skews[k] == 0) skews[k] = 1;
  start_case(skews, first_tick);

  // a lane off for four ticks read is early when it searches again, and joins a tick later
  mark = mark_now();
  run_to_row0();
  want = all_pass(model.tick_counted, 8);
  out_of_sync(want, other, 1, 6);
  to_mid_tick();
  ctrl_rx_lane_en[other] = 1'b0;
  run_ticks(4);
  to_mid_tick();
  ctrl_rx_lane_en[other] = 1'b1;
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);

  // the read-point lane is off for three ticks read, so the other lanes skip a tick. Its run
  // length counted on meanwhile and is 16 when it searches again, so it joins at once, late by
  // the distance.
  mark = mark_now();
  run_to_row0();
  want = all_pass(model.tick_counted, 10);
  out_of_sync(want, lane, 1, SKIP_AFTER + 3);
  want.skipped[SKIP_AFTER] = 1'b1;
  want.stretched[SKIP_AFTER+3] = 1'b1;
  late_reads(want, 1, SKIP_AFTER, distance);
  moves.push_back(distance);
  stretches.push_back(distance);
  lates.push_back(distance);
  to_mid_tick();
  ctrl_rx_lane_en[lane] = 1'b0;
  run_ticks(3);
  to_mid_tick();
  ctrl_rx_lane_en[lane] = 1'b1;
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);

  // the same, and the lane loses a cycle while it is off. Its frames after that cycle start a new
  // run, so it is judged late by the distance plus 1 from the first decision at which it searches
  // and waits until the run length is 16.
  mark = mark_now();
  moves.delete();
  stretches.delete();
  lates.delete();
  run_to_row0();
  want = all_pass(model.tick_counted, 24);
  mods.idle_before = 1;
  if (tx[lane].frame_index > int'(want.origin - first_tick) + 2)
    fail("the frame that should lose a cycle was already sent");
  set_mods(lane, int'(want.origin - first_tick) + 2, mods);
  out_of_sync(want, lane, 1, 2 + FULL_RUN + 1);
  want.skipped[SKIP_AFTER] = 1'b1;
  want.stretched[2+FULL_RUN+1] = 1'b1;
  late_reads(want, 1, SKIP_AFTER, distance);
  moves.push_back(distance);
  stretches.push_back(distance + 1);
  for (int decision = SKIP_AFTER + 2; decision <= 2 + FULL_RUN; decision++)
    lates.push_back(distance + 1);
  to_mid_tick();
  ctrl_rx_lane_en[lane] = 1'b0;
  run_ticks(3);
  to_mid_tick();
  ctrl_rx_lane_en[lane] = 1'b1;
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  skews[lane]++;

  to_mid_tick();
  ctrl_rx_lane_en = '0;
  run_ticks(3);
  to_mid_tick();
  ctrl_rx_lane_en = '1;
  run_ticks(22);
  expect_at_least("rejoin", model.n_rejoin, 10);
  for (int k = 0; k < NUM_LANES; k++) expect_delay(k, 1 + skews[lane] - skews[k]);
endtask

// a lane 8 cycles ahead of the read point rejoins with a read delay of 9 after a slip
task automatic test_rejoin_early8();
  int skews[NUM_LANES] = '{0, 8, 8, 8, 8, 8, 8, 8};
  frame_mods_t mods = no_mods();
  begin_lanes(skews);
  wait_run();
  run_ticks(3);
  mods.glitch = 16'h0040;
  set_mods(0, future_frame(), mods);
  run_ticks(6);
  expect_at_least("slip", model.n_slip, 1);
  if (model.n_stretch != 0) fail("model stretched");
  if (!model.in_sync[0] || model.delay[0] != 9)
    fail("model did not rejoin lane 0 with a read delay of 9");
endtask

// lanes whose latest frame is bad at the end of collect join later
task automatic test_startup_bad();
  int skews[NUM_LANES];
  random_skews(skews, 7);
  start_lanes(skews, random_tick());
  for (int frame = 0; frame < 5; frame++) begin
    frame_mods_t mods = no_mods();
    mods.crc_flip = 1'b1;
    set_mods(4, frame, mods);
    mods = no_mods();
    mods.lane_id_xor = 4'h2;
    set_mods(6, frame, mods);
  end
  apply_reset(2);
  wait_run();
  if (model.insync_start[4] || model.insync_start[6]) fail("model started with a bad lane");
  run_ticks(24);
  expect_at_least("rejoin", model.n_rejoin, 2);
endtask

task automatic test_random();
  int skews[NUM_LANES];
  random_skews(skews, 7);
  begin_lanes(skews);
  wait_run();
  repeat (150) begin
    if ($urandom_range(1, 0) == 1) inject_random(future_frame(), 5);
    run_ticks(1);
  end
  run_ticks(4);
  expect_at_least("slip", model.n_slip, 10);
  expect_at_least("CRC error", model.n_crc, 5);
endtask

task automatic test_reset_traffic();
  int skews[NUM_LANES];
  random_skews(skews, 8);
  begin_lanes(skews);
  repeat (4) begin
    wait_run();
    run_ticks($urandom_range(4, 1));
    run($urandom_range(15, 0));
    apply_reset($urandom_range(5, 1));
  end
  wait_run();
  run_ticks(5);
  expect_at_least("start-up", model.n_starts, 1);
endtask

task automatic run_until(longint target);
  while (cycle < target) step();
endtask

// until the model has seen the first good frame of a start-up
task automatic wait_first_good();
  longint limit = cycle + 200;
  while (model.c15_first < 0 && cycle < limit) step();
  if (model.c15_first < 0) fail("the model saw no good frame");
endtask

// until the next row 0 is read, so the model shows the lanes in sync at the start of that tick
task automatic run_to_row0();
  longint previous = model.r_cur;
  longint limit = cycle + 64;
  while (model.r_cur == previous && cycle < limit) step();
  if (model.r_cur == previous) fail("no tick started");
endtask

// until a word with the given index arrives on a lane in the given cycle or later
task automatic wait_word(int lane, int index, longint earliest);
  longint limit = cycle + 64;
  while (cycle < limit) begin
    int last = model.arrivals[lane].size() - 1;
    if (last >= 0 && model.arrivals[lane][last].cycle >= earliest
        && model.arrivals[lane][last].cycle == cycle - 1
        && model.arrivals[lane][last].word.data[63:60] == 4'(index))
      break;
    step();
  end
  if (cycle >= limit) fail($sformatf("no word %0d on lane %0d", index, lane));
endtask

task automatic wait_slip(int lane);
  longint limit = cycle + 16 * 16;
  run_ticks(1);
  while (!model.slipped[lane] && cycle < limit) run_ticks(1);
  if (!model.slipped[lane]) fail($sformatf("model did not slip lane %0d", lane));
endtask

task automatic wait_join(int lane);
  longint limit = cycle + 16 * 16;
  run_to_row0();
  while (!model.insync_start[lane] && cycle < limit) run_to_row0();
  if (!model.insync_start[lane]) fail($sformatf("model did not join lane %0d", lane));
endtask

function automatic void late_frame(int lane, int frame, int late);
  frame_mods_t mods = no_mods();
  mods.idle_before = late;
  set_mods(lane, frame, mods);
endfunction

function automatic void expect_delay(int lane, int wanted);
  if (!model.in_sync[lane] || model.delay[lane] != wanted)
    fail($sformatf(
         "model has lane %0d %s with read delay %0d, wanted in sync with %0d",
         lane,
         model.in_sync[lane] ? "in sync" : "out of sync",
         model.delay[lane],
         wanted
         ));
endfunction

function automatic void expect_out(int lane);
  if (model.in_sync[lane]) fail($sformatf("model has lane %0d in sync", lane));
endfunction

// three lanes late in one tick: all accepted, then one refused, then one refused for a joining lane
task automatic test_several_late();
  int skews[NUM_LANES];
  int frame;
  int stretches;
  int refusals;
  frame_mods_t mods;

  foreach (skews[k]) skews[k] = 0;
  begin_lanes(skews);
  wait_run();
  run_ticks(2);
  frame = future_frame();
  late_frame(1, frame, 2);
  late_frame(4, frame, 5);
  late_frame(6, frame, 7);
  stretches = model.n_stretch;
  run_ticks(22);
  if (model.n_stretch != stretches + 1 || model.stretch_sizes[$] != 7)
    fail("model did not stretch once by 7");
  expect_delay(6, 1);
  expect_delay(4, 3);
  expect_delay(1, 6);
  foreach (skews[k]) if (k != 1 && k != 4 && k != 6) expect_delay(k, 8);

  // lane 0 waits four words, so lateness up to 5 is allowed and lane 7 is refused
  skews = '{0, 3, 3, 3, 3, 3, 3, 3};
  begin_lanes(skews);
  wait_run();
  run_ticks(2);
  frame = future_frame();
  late_frame(2, frame, 2);
  late_frame(5, frame, 5);
  late_frame(7, frame, 7);
  stretches = model.n_stretch;
  refusals  = model.n_skew;
  run_ticks(22);
  if (model.n_stretch != stretches + 1 || model.stretch_sizes[$] != 5)
    fail("model did not stretch once by 5");
  expect_at_least("skew error", model.n_skew - refusals, 3);
  expect_delay(5, 1);
  expect_delay(2, 4);
  expect_delay(0, 9);
  expect_out(7);
  mods = no_mods();
  mods.idle_before = 6;
  mods.jump = 1;
  set_mods(7, future_frame(), mods);
  run_ticks(8);
  expect_delay(7, 9);

  // lane 0 would join with read delay 7, so lane 2 late by 3 is refused without a stretch
  skews = '{0, 6, 6, 6, 6, 6, 6, 6};
  begin_lanes(skews);
  wait_run();
  run_ticks(2);
  frame = future_frame();
  mods = no_mods();
  mods.glitch = 16'h0100;
  set_mods(0, frame, mods);
  late_frame(2, frame, 3);
  stretches = model.n_stretch;
  refusals  = model.n_skew;
  wait_slip(0);
  wait_join(0);
  run_ticks(1);
  if (model.n_stretch != stretches) fail("model stretched");
  expect_at_least("skew error", model.n_skew - refusals, 2);
  expect_delay(0, 7);
  expect_out(2);
  mods = no_mods();
  mods.idle_before = 13;
  mods.jump = 1;
  set_mods(2, future_frame(), mods);
  run_ticks(8);
  expect_delay(2, 1);
endtask

// lane enables that change while the aligner collects
task automatic test_collect_enable();
  int skews[NUM_LANES];
  longint first;

  // lane 2 is enabled during collect, in time for its frame to take part
  foreach (skews[k]) skews[k] = 0;
  skews[2] = 8;
  ctrl_rx_lane_en = 8'hFB;
  begin_lanes(skews);
  wait_first_good();
  first = model.c15_first;
  run_until(first + 5);
  ctrl_rx_lane_en[2] = 1'b1;
  wait_run();
  if (model.read_point != 2 || !model.insync_start[2])
    fail("model did not take lane 2 as the read point");
  expect_delay(2, 1);
  expect_delay(0, 9);
  run_ticks(4);

  // lane 4 is enabled only after its frame, lane 7 takes part and is disabled before row 0
  skews = '{0, 0, 0, 0, 0, 0, 0, 5};
  ctrl_rx_lane_en = 8'hEF;
  begin_lanes(skews);
  wait_first_good();
  first = model.c15_first;
  wait_word(4, 15, first);
  run(4);
  ctrl_rx_lane_en[4] = 1'b1;
  wait_word(7, 15, first);
  run(6);
  ctrl_rx_lane_en[7] = 1'b0;
  wait_run();
  if (model.read_point != 7) fail("model did not take lane 7 as the read point");
  if (model.insync_start[4] || model.insync_start[7]) fail("model started with lane 4 or 7");
  expect_delay(0, 6);
  // without lane 7 every lane has a surplus of 5, so the third decision skips a tick
  run_ticks(3);
  run_to_row0();
  if (model.n_move != 1 || model.move_sizes[$] != 5) fail("model did not skip with surplus 5");
  expect_delay(0, 1);
  expect_delay(4, 1);
  run_ticks(2);

  // lane 7 was in sync in no tick read, so it is taken back late by 5 only with a run length of
  // 16, which counts while the lane is disabled
  to_mid_tick();
  ctrl_rx_lane_en[7] = 1'b1;
  run_ticks(20);
  if (model.n_stretch != 1 || model.stretch_sizes[$] != 5) fail("model did not stretch by 5");
  expect_delay(7, 1);
  expect_delay(0, 6);
  run_ticks(2);
endtask

// a lane exactly 8 cycles late or early: the tick number tells which
task automatic test_rejoin_exact8();
  int skews[NUM_LANES];
  int stretches;
  frame_mods_t mods;

  // late by 8 with the right tick number: accepted at the decision after the slip
  foreach (skews[k]) skews[k] = 0;
  begin_lanes(skews);
  wait_run();
  run_ticks(2);
  stretches = model.n_stretch;
  late_frame(3, future_frame(), 8);
  wait_slip(3);
  run_ticks(2);
  if (model.n_stretch != stretches + 1 || model.stretch_sizes[$] != 8)
    fail("model did not stretch once by 8");
  expect_delay(3, 1);
  expect_delay(0, 9);

  // a lane 8 cycles early carries the next tick number, so it joins with read delay 9
  stretches = model.n_stretch;
  mods = no_mods();
  mods.glitch = 16'h0010;
  set_mods(0, future_frame(), mods);
  wait_slip(0);
  wait_join(0);
  if (model.n_stretch != stretches) fail("model stretched");
  expect_delay(0, 9);
  run_ticks(2);

  // 8 cycles late with the tick number of the tick after is 8 cycles early
  begin_lanes(skews);
  wait_run();
  run_ticks(2);
  stretches = model.n_stretch;
  mods = no_mods();
  mods.idle_before = 8;
  mods.jump = 1;
  set_mods(3, future_frame(), mods);
  wait_slip(3);
  wait_join(3);
  if (model.n_stretch != stretches) fail("model stretched");
  expect_delay(3, 9);

  // 8 cycles late with the tick number of the tick before is 24 cycles late, refused
  begin_lanes(skews);
  wait_run();
  run_ticks(2);
  mods = no_mods();
  mods.idle_before = 8;
  mods.jump = -1;
  set_mods(3, future_frame(), mods);
  wait_slip(3);
  run_ticks(1);
  expect_refused(3, 20);
endtask

// a lane that slips is out for the next tick although its word 0 falls in that tick's window
task automatic test_slip_boundary();
  int skews[NUM_LANES];
  int latest = 0;
  random_skews(skews, 8);
  foreach (skews[k]) if (skews[k] > skews[latest]) latest = k;
  skews[(latest + 1) % NUM_LANES] = skews[latest];
  begin_lanes(skews);
  wait_run();
  run_ticks(2);
  for (int round = 0; round < 12; round++) begin
    int lane = round < 4 ? read_point_lane() : $urandom_range(NUM_LANES - 1, 0);
    int slips = model.n_slip;
    frame_mods_t mods = no_mods();
    longint seq;
    longint arrival;
    case (round % 3)
      0: begin
        mods.index_word  = 15;
        mods.index_value = 4'd3;
      end
      1: mods.glitch = 16'(1 << $urandom_range(15, 0));
      default: mods.drop_from = 14;
    endcase
    if (lane < 0) lane = 0;
    set_mods(lane, future_frame(), mods);
    while (model.n_slip == slips && cycle < 400000) run_ticks(1);
    if (!model.slipped[lane]) fail($sformatf("model did not slip lane %0d", lane));
    run_to_row0();
    model.newest_word0(lane, model.r_cur - 2, seq, arrival);
    // after dropped words the next word 0 breaks the order and is no read position
    if ((round % 3 != 2) && (seq < 0 || arrival < model.r_cur - 10))
      fail($sformatf("lane %0d has no word 0 in the window of the tick after its slip", lane));
    if (model.insync_start[lane]) fail($sformatf("model rejoined lane %0d at once", lane));
    // a lane whose word 15 comes 0 or 1 cycle before the read point's misses the first window
    run_to_row0();
    if (!model.insync_start[lane]) run_to_row0();
    if (!model.insync_start[lane] && (round % 3 == 2)) run_to_row0();
    if (!model.insync_start[lane])
      fail($sformatf("model did not rejoin lane %0d in time", lane));
    run_ticks(2);
  end
endtask

// a late lane joins at the first decision at which a good frame of it is ready, and a bad frame
// of a lane in sync fails that tick alone
task automatic test_late_gap();
  int skews[NUM_LANES] = '{0, 0, 0, 0, 0, 0, 0, 0};
  logic [TICK_W-1:0] first_tick;
  frame_mods_t mods = no_mods();
  outcome_t want;
  mark_t mark;
  int frame;
  int moves[$];
  int stretches[$];
  int lates[$];

  // lane 6 falls 3 cycles behind in a frame that fails its CRC, so the frame after it makes the
  // lane ready two decisions later
  start_case(skews, first_tick);
  frame = future_frame();
  mods.idle_before = 1;
  mods.gap_word = 5;
  mods.gap_length = 2;
  mods.crc_flip = 1'b1;
  set_mods(6, frame, mods);
  mods = no_mods();
  mods.crc_flip = 1'b1;
  set_mods(6, frame + 6, mods);
  want = all_pass(first_tick + TICK_W'(frame), 10);
  slip_out(want, 6, 0, 3);
  want.stretched[3] = 1'b1;
  crc_fail(want, 6, 6);
  read_on(want, 6, 6, 7);
  stretches.push_back(3);
  lates.push_back(3);
  mark = mark_now();
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  for (int k = 0; k < NUM_LANES; k++) expect_delay(k, k == 6 ? 1 : 4);

  // a gap inside a frame of the lane in sync fails that tick with a slip, and the lane is back
  // by a stretch of 1 two ticks later
  frame = future_frame();
  mods = no_mods();
  mods.gap_word = 9;
  mods.gap_length = 1;
  set_mods(6, frame, mods);
  want = all_pass(first_tick + TICK_W'(frame), 8);
  slip_out(want, 6, 0, 2);
  want.stretched[2] = 1'b1;
  late_reads(want, 0, 2, 3);
  stretches.delete();
  lates.delete();
  stretches.push_back(1);
  lates.push_back(1);
  mark = mark_now();
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  for (int k = 0; k < NUM_LANES; k++) expect_delay(k, k == 6 ? 1 : 5);
endtask

// a false word 0 inside a frame on one lane at zero skew costs that lane one tick
task automatic test_false_word0();
  int skews[NUM_LANES] = '{0, 0, 0, 0, 0, 0, 0, 0};
  frame_mods_t mods = no_mods();
  begin_lanes(skews);
  wait_run();
  run_ticks(3);
  mods.index_xor[2] = 4'h4;
  mods.index_xor[8] = 4'h8;
  set_mods(3, future_frame(), mods);
  run_ticks(8);
  if (model.n_crc != 1) fail($sformatf("model counted %0d CRC errors", model.n_crc));
  if (model.n_slip != 0 || model.n_stretch != 0 || model.n_move != 0 || model.n_skew != 0)
    fail("model slipped, refused or moved the read point");
  if (model.n_lane_fail != 1) fail($sformatf("model failed %0d lane ticks", model.n_lane_fail));
  expect_delay(3, 1);
endtask

// a flipped word index on a lane 8 cycles ahead loses that tick only, except in word 15
task automatic test_index_flip_early();
  int skews[NUM_LANES] = '{0, 8, 8, 8, 8, 8, 8, 8};
  frame_mods_t mods = no_mods();
  int failures;
  begin_lanes(skews);
  wait_run();
  run_ticks(3);
  failures = model.n_lane_fail;
  mods.index_xor[12] = 4'h1;
  set_mods(0, future_frame(), mods);
  run_ticks(6);
  if (model.n_crc != 1 || model.n_slip != 0) fail("model did not fail exactly one tick");
  if (model.n_lane_fail != failures + 1) fail("model failed more than one lane tick");
  expect_delay(0, 9);

  // word 15 read with another index is not the frame's word 15: a slip, back a tick later
  mods = no_mods();
  mods.index_xor[15] = 4'h2;
  set_mods(0, future_frame(), mods);
  wait_slip(0);
  wait_join(0);
  expect_delay(0, 9);
  if (model.n_stretch != 0 || model.n_move != 0) fail("model moved the read point");
endtask

// a wrong word index under a matching crc is a misplaced frame: a slip, not a crc error
task automatic test_index_good_crc();
  int skews[NUM_LANES] = '{0, 2, 2, 2, 2, 2, 2, 2};
  frame_mods_t mods = no_mods();
  begin_lanes(skews);
  wait_run();
  run_ticks(3);
  mods.index_word  = 14;
  mods.index_value = 4'd2;
  set_mods(0, future_frame(), mods);
  wait_slip(0);
  if (model.n_crc != 0 || model.n_framing != 1) fail("model did not count one framing error");
  wait_join(0);
  expect_delay(0, 3);
endtask

// every front end restarts with a new phase and the lanes come back with their old skews. Up to
// 8 cycles later the lanes are late, in sync in the tick before, and taken back by a stretch.
// Further, or with other tick numbers, they are out of range with no lane held, and start-up runs
// again.
task automatic test_restart_all();
  for (int round = 0; round < 4; round++) begin
    int skews[NUM_LANES];
    int latest = 0;
    bit far = round >= 2;
    int shift = far ? $urandom_range(14, 9) : $urandom_range(MAX_LATE, 1);
    int jump = far && $urandom_range(1, 0) == 1 ? 3 : 0;
    int restarts;
    int stretches;
    int refusals;
    int joining = 0;
    int refused = 0;
    int largest = 0;
    bit restart;
    random_skews(skews, 8);
    foreach (skews[k]) if (skews[k] > skews[latest]) latest = k;

    // with no lane held the lanes late by 8 or less join, and more lanes beyond that restart
    for (int k = 0; k < NUM_LANES; k++) begin
      int lateness = shift - skews[latest] + skews[k];
      if (jump == 0 && lateness <= MAX_LATE) begin
        joining++;
        if (lateness > largest) largest = lateness;
      end else begin
        refused++;
      end
    end
    restart = refused > joining;
    begin_lanes(skews);
    wait_run();
    run_ticks(3);
    restarts = model.n_restart;
    stretches = model.n_stretch;
    refusals = model.n_skew;
    for (int k = 0; k < NUM_LANES; k++) begin
      frame_mods_t mods = no_mods();
      mods.idle_before = shift;
      mods.jump = jump;
      set_mods(k, future_frame(), mods);
    end
    run_ticks(40);
    if (restart && model.n_restart != restarts + 1)
      fail($sformatf("model did not go back to start-up once after a shift by %0d", shift));
    if (!restart && (model.n_restart != restarts || model.stretch_sizes[stretches] != largest))
      fail($sformatf("model did not stretch by %0d after a shift by %0d", largest, shift));
    if (!restart && (model.n_skew - refusals != refused))
      fail($sformatf("model refused %0d lanes after a shift by %0d, wanted %0d",
                     model.n_skew - refusals, shift, refused));
    if (!restart && model.n_stretch != stretches + (refused > 0 ? 2 : 1))
      fail($sformatf("model stretched %0d times after a shift by %0d", model.n_stretch - stretches,
                     shift));
    for (int k = 0; k < NUM_LANES; k++) expect_delay(k, 1 + skews[latest] - skews[k]);
  end
endtask

// a lane that stays in sync but dies in the skipped tick has no word 0 to move to
task automatic test_skip_dead_lane();
  int skews[NUM_LANES];
  int lane = $urandom_range(NUM_LANES - 1, 0);
  int other = (lane + 1) % NUM_LANES;
  longint limit;
  one_latest(skews, lane, 3);
  begin_lanes(skews);
  wait_run();
  run_ticks(3);
  tx[lane].dead = 1'b1;
  limit = cycle + 16 * 8;
  while (!model.skip_next && cycle < limit) step();
  if (!model.skip_next) fail("model did not decide a skip");
  // the lane dies after most of the skipped frame, before the word 0 it would move to
  run(8);
  tx[other].dead = 1'b1;
  run_to_row0();
  if (model.insync_start[other]) fail($sformatf("model kept lane %0d in sync", other));
  if (model.n_slip != 1) fail("model counted a slip for the lane that left sync");
  run_ticks(4);
  tx[other].dead = 1'b0;
  tx[lane].dead = 1'b0;
  run_ticks(24);
  expect_delay(lane, 1);
  expect_delay(other, 4);
endtask

// the read-point lane loses one to four whole frames at a time, 24 ticks apart. One lost frame
// costs no tick, because the lane is ready early at the decision two ticks later. Two or more
// cost a skip. The lane was then out of sync in the two ticks read before each later decision,
// so it waits, late by the surplus, until its run length is 16.
task automatic test_flicker();
  int skews[NUM_LANES];
  int lane = $urandom_range(NUM_LANES - 1, 0);
  int distance = 3;
  int period = 24;
  logic [TICK_W-1:0] first_tick;
  frame_mods_t mods = no_mods();
  outcome_t want;
  mark_t mark;
  int first;
  int moves[$];
  int stretches[$];
  int lates[$];
  one_latest(skews, lane, distance);
  start_case(skews, first_tick);
  first = future_frame();
  want = all_pass(first_tick + TICK_W'(first), 4 * period + 2);
  mods.drop_from = 0;
  for (int lost = 1; lost <= 4; lost++) begin
    int at = period * (lost - 1);
    int back = lost == 1 ? at + 3 : at + lost + FULL_RUN + 1;
    for (int frame = 0; frame < lost; frame++) set_mods(lane, first + at + frame, mods);
    slip_out(want, lane, at, back);
    late_reads(want, at, at + SKIP_AFTER, distance);
    if (lost > 1) begin
      int ready_from = at + lost + 1 > at + SKIP_AFTER + 1 ? at + lost + 1 : at + SKIP_AFTER + 1;
      want.skipped[at+SKIP_AFTER] = 1'b1;
      want.stretched[back] = 1'b1;
      moves.push_back(distance);
      stretches.push_back(distance);
      for (int decision = ready_from; decision < back; decision++) lates.push_back(distance);
    end
  end
  mark = mark_now();
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  expect_delay(lane, 1);
endtask

// a word 15 whose index reads 0 in the skipped tick is a break, so the word 0 after it is in order
// and every lane that stays in sync moves to it at the skip
task automatic test_skip_zero_index();
  int distances[3] = '{1, 4, 8};
  foreach (distances[i]) begin
    int skews[NUM_LANES];
    int distance = distances[i];
    int lane = $urandom_range(NUM_LANES - 1, 0);
    int other = (lane + 1 + $urandom_range(NUM_LANES - 2, 0)) % NUM_LANES;
    logic [TICK_W-1:0] first_tick = random_tick();
    logic [TICK_W-1:0] skipped;
    int frame;
    int crc_before;
    int slips_before;
    longint limit;
    frame_mods_t mods;

    one_latest(skews, lane, distance);
    start_lanes(skews, first_tick);
    apply_reset($urandom_range(6, 2));
    wait_run();
    run_ticks(3);

    // the read-point lane dies in the next tick, so the third decision after it skips
    skipped = model.tick_final + TICK_W'(4);
    frame = int'(skipped - first_tick);
    if (tx[other].frame_index >= frame) fail("the frame of the skipped tick was already sent");
    mods = no_mods();
    mods.index_word = WORDS_PER_FRAME - 1;
    mods.index_value = '0;
    set_mods(other, frame, mods);
    mods = no_mods();
    mods.crc_flip = 1'b1;
    set_mods(other, frame + 1, mods);
    crc_before = model.n_crc;
    slips_before = model.n_slip;
    tx[lane].dead = 1'b1;

    limit = cycle + 16 * 8;
    while (!model.skip_next && cycle < limit) step();
    if (!model.skip_next || model.next_tick != skipped + TICK_W'(1))
      fail($sformatf("model did not skip tick %0d", skipped));
    run_to_row0();
    if (!model.insync_start[other]) fail($sformatf("model took lane %0d out of sync", other));
    run_ticks(4);
    if (model.n_crc != crc_before + 1)
      fail($sformatf("model counted %0d CRC errors, wanted 1", model.n_crc - crc_before));
    if (model.n_slip != slips_before + 1)
      fail($sformatf("model slipped %0d times, wanted once", model.n_slip - slips_before));
    expect_delay(other, 1 + skews[(lane + 1) % NUM_LANES] - skews[other]);
    tx[lane].dead = 1'b0;
  end
endtask

// a lane at the read point's phase misses a frame and is ready two decisions later, when its word
// 15 reads 0, and it joins on the word 0 that follows that break
task automatic test_join_zero_index();
  int skews[NUM_LANES];
  int lane = $urandom_range(NUM_LANES - 1, 0);
  int frame;
  int failures;
  int rejoins;
  frame_mods_t mods;
  foreach (skews[k]) skews[k] = 4;
  begin_lanes(skews);
  wait_run();
  run_ticks(3);
  frame = future_frame();
  mods = no_mods();
  mods.drop_from = 0;
  set_mods(lane, frame, mods);
  mods = no_mods();
  mods.index_word = WORDS_PER_FRAME - 1;
  mods.index_value = '0;
  set_mods(lane, frame + 2, mods);
  failures = model.n_lane_fail;
  rejoins = model.n_rejoin;
  run_ticks(12);
  if (model.n_rejoin != rejoins + 1)
    fail($sformatf("model joined lane %0d %0d times, wanted once", lane, model.n_rejoin - rejoins));
  if (model.n_lane_fail != failures + 3)
    fail($sformatf("model failed %0d lane ticks, wanted 3", model.n_lane_fail - failures));
  expect_delay(lane, 1);
endtask

// a realign in a random cycle of the gap after row 15, once the decision has moved the read point
task automatic realign_in_gap(string move);
  longint at = $urandom_range(int'(model.r_next - 1), int'(model.r_cur + FRAME_CYCLES));
  run_until(at);
  realign_request = 1'b1;
  step();
  if (model.pending_realign || model.idle_at != at + 1)
    fail($sformatf("model did not take the realign in cycle %0d as one in the %s gap", at, move));
  wait_idle();
endtask

// a realign between two ticks, in the gap of a skip and then of a stretch, goes to idle and clears
// the in-sync mask in the next cycle
task automatic test_realign_gap();
  repeat (3) begin
    int skews[NUM_LANES];
    int lane = $urandom_range(NUM_LANES - 1, 0);
    int distance = $urandom_range(8, 2);
    int starts;
    longint limit;
    one_latest(skews, lane, distance);
    begin_lanes(skews);
    wait_run();
    run_ticks(3);

    tx[lane].dead = 1'b1;
    limit = cycle + 16 * 8;
    while (!model.skip_next && cycle < limit) step();
    if (!model.skip_next) fail("model did not decide a skip");
    realign_in_gap("skip");
    starts = model.n_starts;
    wait_run();
    run_ticks(2);

    tx[lane].dead = 1'b0;
    limit = cycle + 16 * 30;
    while (!model.stretched_next && cycle < limit) step();
    if (!model.stretched_next) fail("model did not decide a stretch");
    realign_in_gap("stretch");
    wait_run();
    run_ticks(4);
    expect_at_least("start-up", model.n_starts - starts, 2);
    expect_delay(lane, 1);
  end
endtask

// the read-point lane loses one cycle for good, between frames (gap_word 0) or before a word of
// a frame. Its frame of the gap tick fails and makes it ready late by 1 at the next decision, so
// a stretch of 1 takes it back two ticks after the gap, with every tick read.
task automatic gap_on_read_point(int gap_word);
  int skews[NUM_LANES] = '{2, 5, 2, 1, 3, 2, 0, 0};
  logic [TICK_W-1:0] first_tick;
  frame_mods_t mods = no_mods();
  outcome_t want;
  mark_t mark;
  int gap_frame;
  int moves[$];
  int stretches[$];
  int lates[$];

  start_case(skews, first_tick, 30);
  gap_frame = future_frame();
  if (gap_word == 0) mods.idle_before = 1;
  else begin
    mods.gap_word   = gap_word;
    mods.gap_length = 1;
  end
  set_mods(1, gap_frame, mods);

  want = all_pass(first_tick + TICK_W'(gap_frame), 8);
  slip_out(want, 1, 0, 2);
  want.stretched[2] = 1'b1;
  late_reads(want, 0, 2, surplus_without(1, skews));
  read_on(want, 1, 2, 9);
  stretches.push_back(1);
  lates.push_back(1);
  $display("gap before word %0d of tick %0d on lane 1, which should pass again from tick %0d",
           gap_word, want.origin, want.origin + TICK_W'(2));

  mark = mark_now();
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  skews[1]++;
  for (int k = 0; k < NUM_LANES; k++) expect_delay(k, 1 + skews[1] - skews[k]);
endtask

task automatic test_gap_read_point();
  gap_on_read_point(0);
endtask

// after word 0, in mid-frame, and before word 15, where the lane is still held with a fill of 0
task automatic test_gap_read_point_inside();
  int words[3] = '{1, 8, 15};
  foreach (words[i]) gap_on_read_point(words[i]);
endtask

// the case of gap_read_point, and lane 1's frames of the gap tick and the next fail their CRC
task automatic test_gap_read_point_errors();
  int skews[NUM_LANES] = '{2, 5, 2, 1, 3, 2, 0, 0};
  logic [TICK_W-1:0] first_tick;
  frame_mods_t mods = no_mods();
  outcome_t want;
  mark_t mark;
  int gap_frame;
  int surplus;
  int moves[$];
  int stretches[$];
  int lates[$];

  start_case(skews, first_tick);
  gap_frame = future_frame();
  mods.idle_before = 1;
  mods.crc_flip = 1'b1;
  set_mods(1, gap_frame, mods);
  mods = no_mods();
  mods.crc_flip = 1'b1;
  set_mods(1, gap_frame + 1, mods);
  surplus = surplus_without(1, skews);

  // lane 1 is ready at none of the decisions of the gap tick to + 2, so these three count and
  // + 3 is skipped. Its frame of + 2 comes too late for the decision of + 2 and starts a run. From
  // + 4 on it is ready late by 1 plus the surplus, after two ticks read out of sync, so it waits
  // for the frame of + 17, whose run length is 16.
  want = all_pass(first_tick + TICK_W'(gap_frame), 24);
  slip_out(want, 1, 0, 2 + FULL_RUN + 1);
  want.skipped[SKIP_AFTER] = 1'b1;
  want.stretched[2+FULL_RUN+1] = 1'b1;
  late_reads(want, 0, SKIP_AFTER, surplus);
  moves.push_back(surplus);
  stretches.push_back(1 + surplus);
  for (int decision = SKIP_AFTER + 1; decision <= 2 + FULL_RUN; decision++)
    lates.push_back(1 + surplus);
  $display("lane 1 fails from tick %0d, tick %0d is skipped and lane 1 passes again from %0d",
           want.origin, want.origin + TICK_W'(SKIP_AFTER),
           want.origin + TICK_W'(2 + FULL_RUN + 1));

  mark = mark_now();
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  skews[1]++;
  for (int k = 0; k < NUM_LANES; k++) expect_delay(k, 1 + skews[1] - skews[k]);
endtask

// the read-point lane is late by 1 after a gap and fails a frame every 10 ticks for 60 ticks
task automatic test_gap_flaky();
  int skews[NUM_LANES] = '{0, 5, 0, 0, 0, 0, 0, 0};
  int period = 10;
  int errors = 6;
  logic [TICK_W-1:0] first_tick;
  frame_mods_t mods = no_mods();
  outcome_t want;
  mark_t mark;
  int gap_frame;
  int moves[$];
  int stretches[$];
  int lates[$];

  start_case(skews, first_tick);
  gap_frame = future_frame();
  mods.idle_before = 1;
  set_mods(1, gap_frame, mods);
  mods = no_mods();
  mods.crc_flip = 1'b1;
  for (int i = 1; i <= errors; i++) set_mods(1, gap_frame + period * i, mods);

  // back by a stretch of 1 two ticks after the gap, then each bad frame fails its own tick
  want = all_pass(first_tick + TICK_W'(gap_frame), period * errors + 6);
  slip_out(want, 1, 0, 2);
  want.stretched[2] = 1'b1;
  late_reads(want, 0, 2, surplus_without(1, skews));
  for (int i = 1; i <= errors; i++) begin
    crc_fail(want, 1, period * i);
    read_on(want, 1, period * i, period * i + 1);
  end
  stretches.push_back(1);
  lates.push_back(1);

  mark = mark_now();
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  skews[1]++;
  for (int k = 0; k < NUM_LANES; k++) expect_delay(k, 1 + skews[1] - skews[k]);
endtask

// lane 2 falls behind the read-point lane after a gap, and the old read-point lane dies for good
// 4 ticks later
task automatic test_gap_lost_read_point();
  int skews[NUM_LANES] = '{2, 6, 5, 1, 3, 2, 1, 3};
  int gap = 3;
  int dies = 4;
  logic [TICK_W-1:0] first_tick;
  frame_mods_t mods = no_mods();
  outcome_t want;
  mark_t mark;
  int gap_frame;
  int late;
  int moves[$];
  int stretches[$];
  int lates[$];

  start_case(skews, first_tick);
  gap_frame = future_frame();
  late_frame(2, gap_frame, gap);
  mods.drop_from = 0;
  for (int frame = gap_frame + dies; frame < gap_frame + dies + 64; frame++)
    set_mods(1, frame, mods);
  late = gap - (skews[1] - skews[2]);

  // lane 2 joins by a stretch two ticks after the gap and is the read-point lane when lane 1 dies,
  // so that loss moves nothing
  want = all_pass(first_tick + TICK_W'(gap_frame), 10);
  slip_out(want, 2, 0, 2);
  slip_out(want, 1, dies, NO_TICK);
  want.stretched[2] = 1'b1;
  read_on(want, 1, 0, 2);
  read_on(want, 2, 2, 11);
  stretches.push_back(late);
  lates.push_back(late);
  $display("lane 2 fails from tick %0d and passes again from %0d, lane 1 fails from %0d",
           want.origin, want.origin + TICK_W'(2), want.origin + TICK_W'(dies));

  mark = mark_now();
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  skews[2] += gap;
  for (int k = 0; k < NUM_LANES; k++) if (k != 1) expect_delay(k, 1 + skews[2] - skews[k]);
  expect_out(1);
endtask

// the case of gap_read_point, and lane 1 is disabled for three ticks read before it is judged
task automatic test_gap_enable_toggle();
  int skews[NUM_LANES] = '{2, 5, 2, 1, 3, 2, 0, 0};
  logic [TICK_W-1:0] first_tick;
  frame_mods_t mods = no_mods();
  outcome_t want;
  mark_t mark;
  int gap_frame;
  int surplus;
  int moves[$];
  int stretches[$];
  int lates[$];

  start_case(skews, first_tick);
  gap_frame = future_frame();
  mods.idle_before = 1;
  set_mods(1, gap_frame, mods);
  surplus = surplus_without(1, skews);

  // lane 1 is disabled in gap tick + 1, + 2 and + 4, so the decisions of the gap tick to + 2 count
  // and + 3 is skipped. Enabled again from + 5, it is ready late by 1 plus the surplus at every
  // decision from + 5 on. Its run started with the frame of the gap tick, so it waits until the
  // decision of + 16.
  want = all_pass(first_tick + TICK_W'(gap_frame), 22);
  slip_out(want, 1, 0, 1);
  out_of_sync(want, 1, 1, FULL_RUN + 1);
  want.skipped[SKIP_AFTER] = 1'b1;
  want.stretched[FULL_RUN+1] = 1'b1;
  late_reads(want, 0, SKIP_AFTER, surplus);
  moves.push_back(surplus);
  stretches.push_back(1 + surplus);
  for (int decision = SKIP_AFTER + 2; decision <= FULL_RUN; decision++)
    lates.push_back(1 + surplus);
  $display("lane 1 fails from tick %0d, tick %0d is skipped and lane 1 passes again from %0d",
           want.origin, want.origin + TICK_W'(SKIP_AFTER), want.origin + TICK_W'(FULL_RUN + 1));

  mark = mark_now();
  run_to_tick(want.origin);
  to_mid_tick();
  ctrl_rx_lane_en[1] = 1'b0;
  run_ticks(3);
  to_mid_tick();
  ctrl_rx_lane_en[1] = 1'b1;
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  skews[1]++;
  for (int k = 0; k < NUM_LANES; k++) expect_delay(k, 1 + skews[1] - skews[k]);
endtask

// lane 1 is 6 cycles behind every other lane, so the others could take a surplus of 6
localparam int WIDE_SKEWS[NUM_LANES] = '{0, 7, 1, 0, 1, 1, 0, 1};

// lane 1 leaves one idle cycle before its word 0 and goes on one cycle later
task automatic test_gap_read_point_wide();
  int skews[NUM_LANES] = WIDE_SKEWS;
  logic [TICK_W-1:0] first_tick;
  frame_mods_t mods = no_mods();
  outcome_t want;
  mark_t mark;
  int gap_frame;
  int moves[$];
  int stretches[$];
  int lates[$];

  start_case(skews, first_tick, 30);
  gap_frame = future_frame();
  mods.idle_before = 1;
  set_mods(1, gap_frame, mods);

  want = all_pass(first_tick + TICK_W'(gap_frame), 12);
  slip_out(want, 1, 0, 2);
  want.stretched[2] = 1'b1;
  late_reads(want, 0, 2, surplus_without(1, skews));
  read_on(want, 1, 2, 13);
  stretches.push_back(1);
  lates.push_back(1);

  mark = mark_now();
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  skews[1]++;
  for (int k = 0; k < NUM_LANES; k++) expect_delay(k, 1 + skews[1] - skews[k]);
endtask

// the gap of gap_read_point_wide, and one frame in ten of lane 1 fails its CRC from the gap tick
// plus first_error on
task automatic gap_then_bad_frames(int first_error);
  int skews[NUM_LANES] = WIDE_SKEWS;
  int period = 10;
  logic [TICK_W-1:0] first_tick;
  frame_mods_t mods = no_mods();
  outcome_t want;
  mark_t mark;
  int gap_frame;
  int back;
  int moves[$];
  int stretches[$];
  int lates[$];

  start_case(skews, first_tick, 30);
  gap_frame = future_frame();
  mods.idle_before = 1;
  set_mods(1, gap_frame, mods);

  // a bad frame of the gap tick leaves lane 1 unready at the next decision, which delays its
  // return by a tick. It is still taken back at once with a run length of 1, because it was in
  // sync in the gap tick, one of the two ticks read before that decision. A bad frame of the tick
  // after comes after that decision and costs nothing.
  back = first_error == 0 ? 3 : 2;
  want = all_pass(first_tick + TICK_W'(gap_frame), 45);
  slip_out(want, 1, 0, back);
  want.stretched[back] = 1'b1;
  late_reads(want, 0, back, surplus_without(1, skews));
  read_on(want, 1, back, want.last + 1);
  for (int error = first_error; error <= want.last; error += period) begin
    mods = no_mods();
    mods.idle_before = error == 0 ? 1 : 0;
    mods.crc_flip = 1'b1;
    set_mods(1, gap_frame + error, mods);
    if (error >= back) crc_fail(want, 1, error);
  end
  stretches.push_back(1);
  lates.push_back(1);
  $display("lane 1 fails its CRC from tick %0d on, every %0d ticks, and passes again from %0d",
           want.origin + TICK_W'(first_error), period, want.origin + TICK_W'(back));

  mark = mark_now();
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  skews[1]++;
  for (int k = 0; k < NUM_LANES; k++) expect_delay(k, 1 + skews[1] - skews[k]);
endtask

task automatic test_gap_read_point_flaky();
  gap_then_bad_frames(0);
  gap_then_bad_frames(1);
endtask

// lanes 2 and 5 share the latest phase. Lane 5 leaves one idle cycle before a word 0 and goes on
// one cycle later, and lane 2 stops for good four ticks after that.
task automatic test_gap_then_lost();
  int skews[NUM_LANES] = '{0, 1, 6, 0, 1, 6, 1, 0};
  int dies = 4;
  logic [TICK_W-1:0] first_tick;
  frame_mods_t mods = no_mods();
  outcome_t want;
  mark_t mark;
  int gap_frame;
  int moves[$];
  int stretches[$];
  int lates[$];

  start_case(skews, first_tick);
  gap_frame = future_frame();
  late_frame(5, gap_frame, 1);
  mods.drop_from = 0;
  for (int frame = gap_frame + dies; frame < gap_frame + dies + 64; frame++)
    set_mods(2, frame, mods);

  // lane 5 joins by a stretch of 1 and is the read-point lane when lane 2 stops
  want = all_pass(first_tick + TICK_W'(gap_frame), 12);
  slip_out(want, 5, 0, 2);
  slip_out(want, 2, dies, NO_TICK);
  want.stretched[2] = 1'b1;
  read_on(want, 2, 0, 2);
  read_on(want, 5, 2, 13);
  stretches.push_back(1);
  lates.push_back(1);

  mark = mark_now();
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  skews[5]++;
  for (int k = 0; k < NUM_LANES; k++) if (k != 2) expect_delay(k, 1 + skews[5] - skews[k]);
  expect_out(2);
endtask

// every lane at one skew leaves one idle cycle before a word 0 and goes on one cycle later. No lane
// is held at the decision of the gap tick, so the read point stays. The lanes were in sync in the
// gap tick, so at the next decision they are taken back late by 1 with a stretch, and no tick is
// lost.
task automatic test_gap_all_lanes();
  int cases[3] = '{1, 4, 7};
  foreach (cases[i]) begin
    int skews[NUM_LANES];
    logic [TICK_W-1:0] first_tick;
    outcome_t want;
    mark_t mark;
    int gap_frame;
    int moves[$];
    int stretches[$];
    int lates[$];

    foreach (skews[k]) skews[k] = cases[i];
    start_case(skews, first_tick, 30);
    gap_frame = future_frame();
    for (int k = 0; k < NUM_LANES; k++) late_frame(k, gap_frame, 1);

    // the gap tick and the next are read at the old phase, one cycle before the word 15s
    want = all_pass(first_tick + TICK_W'(gap_frame), 12);
    for (int k = 0; k < NUM_LANES; k++) begin
      slip_out(want, k, 0, 2);
      lates.push_back(1);
    end
    want.stretched[2] = 1'b1;
    read_on(want, 0, 0, want.last + 1);
    late_reads(want, 0, 2, -1);
    stretches.push_back(1);
    $display("skew %0d: every lane fails ticks %0d and %0d and passes again from %0d", cases[i],
             want.origin, want.origin + 1'b1, want.origin + TICK_W'(2));

    mark = mark_now();
    run_to_last(want, mark);
    check_outcome(want, mark);
    check_model(mark, moves, stretches, lates);
    for (int k = 0; k < NUM_LANES; k++) expect_delay(k, 1);
  end
endtask

// the read-point lane is silent for three ticks and sends three, for 100 ticks. Its first silence
// costs a skip. It is late by the surplus whenever it is ready after that, was out of sync in the
// two ticks read before, and never reaches a run length of 16, so it waits and no other tick is
// lost.
task automatic test_read_point_flaps();
  int skews[NUM_LANES];
  int lane = $urandom_range(NUM_LANES - 1, 0);
  int latest;
  int surplus;
  logic [TICK_W-1:0] first_tick;
  frame_mods_t mods = no_mods();
  outcome_t want;
  mark_t mark;
  int first;
  int moves[$];
  int stretches[$];
  int lates[$];

  foreach (skews[k]) skews[k] = $urandom_range(4, 0);
  skews[lane] = 8;
  latest = (lane + 1 + $urandom_range(NUM_LANES - 2, 0)) % NUM_LANES;
  skews[latest] = 4;
  surplus = surplus_without(lane, skews);
  start_case(skews, first_tick, 30);
  first = future_frame();

  // decisions last and last + 1 fall in a silence, so the model has judged no more late lanes
  want = all_pass(first_tick + TICK_W'(first), 103);
  mods.drop_from = 0;
  for (int frame = 0; frame <= want.last + 8; frame++)
    if (frame % 6 < 3) set_mods(lane, first + frame, mods);
  slip_out(want, lane, 0, NO_TICK);
  want.skipped[SKIP_AFTER] = 1'b1;
  late_reads(want, 0, SKIP_AFTER, surplus);
  read_on(want, latest, SKIP_AFTER + 1, want.last + 1);
  moves.push_back(surplus);
  for (int decision = SKIP_AFTER + 1; decision <= want.last; decision++)
    if ((decision - 1) % 6 >= 3) lates.push_back(surplus);
  $display("lane %0d flaps from tick %0d, tick %0d is skipped and lane %0d is read from %0d", lane,
           want.origin, want.origin + TICK_W'(SKIP_AFTER), latest,
           want.origin + TICK_W'(SKIP_AFTER + 1));

  mark = mark_now();
  run_to_last(want, mark);
  check_outcome(want, mark);
  check_model(mark, moves, stretches, lates);
  expect_out(lane);
  expect_delay(latest, 1);
endtask

task automatic run_test(string name);
  case (name)
    "static_skew": test_static_skew();
    "skew_sweep": test_skew_sweep();
    "skew_nine": test_skew_nine();
    "skew_nine_late": test_skew_nine_late();
    "crc_error": test_crc_error();
    "framing_error": test_framing_error();
    "valid_drop": test_valid_drop();
    "gap": test_gap();
    "dead_lane": test_dead_lane();
    "read_point_dies": test_read_point_dies();
    "late_rejoin": test_late_rejoin();
    "beyond_window": test_beyond_window();
    "align_ahead": test_align_ahead();
    "jump_all": test_jump_all();
    "jump_seven": test_jump_seven();
    "majority_tie": test_majority_tie();
    "lone_rejoin": test_lone_rejoin();
    "realign": test_realign();
    "lane_enable": test_lane_enable();
    "rejoin_early8": test_rejoin_early8();
    "startup_bad": test_startup_bad();
    "random": test_random();
    "reset_traffic": test_reset_traffic();
    "several_late": test_several_late();
    "collect_enable": test_collect_enable();
    "rejoin_exact8": test_rejoin_exact8();
    "slip_boundary": test_slip_boundary();
    "late_gap": test_late_gap();
    "false_word0": test_false_word0();
    "index_flip_early": test_index_flip_early();
    "restart_all": test_restart_all();
    "index_good_crc": test_index_good_crc();
    "skip_dead_lane": test_skip_dead_lane();
    "flicker": test_flicker();
    "skip_zero_index": test_skip_zero_index();
    "join_zero_index": test_join_zero_index();
    "realign_gap": test_realign_gap();
    "gap_read_point": test_gap_read_point();
    "gap_read_point_inside": test_gap_read_point_inside();
    "gap_read_point_errors": test_gap_read_point_errors();
    "gap_flaky": test_gap_flaky();
    "gap_lost_read_point": test_gap_lost_read_point();
    "gap_enable_toggle": test_gap_enable_toggle();
    "gap_read_point_wide": test_gap_read_point_wide();
    "gap_read_point_flaky": test_gap_read_point_flaky();
    "gap_then_lost": test_gap_then_lost();
    "gap_all_lanes": test_gap_all_lanes();
    "read_point_flaps": test_read_point_flaps();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
