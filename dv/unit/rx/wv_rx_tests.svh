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

// a spread of 9: the lowest-numbered set of seven wins, lane 7 is refused every tick
task automatic test_skew_nine();
  int skews[NUM_LANES] = '{0, 4, 4, 4, 4, 4, 4, 9};
  begin_lanes(skews);
  wait_run();
  run_ticks(12);
  expect_at_least("skew error", model.n_skew, 8);
  if (model.in_sync[7]) fail("model has lane 7 in sync");
  if (model.n_stretch != 0) fail("model stretched");
endtask

// a lane 9 cycles behind all others falls in the window of the next tick and fails its tick number
task automatic test_skew_nine_late();
  int skews[NUM_LANES] = '{0, 0, 0, 0, 0, 9, 0, 0};
  begin_lanes(skews);
  wait_run();
  run_ticks(12);
  expect_at_least("slip", model.n_slip, 4);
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
  expect_at_least("framing error", model.n_framing, 10);
  expect_at_least("slip", model.n_slip, 4);
  expect_at_least("rejoin", model.n_rejoin, 4);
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
  mods.gap_word = 9;
  set_mods(5, future_frame(), mods);
  run_ticks(8);
  expect_at_least("slip", model.n_slip, 1);
  expect_at_least("stretch", model.n_stretch, 1);
  if (!model.in_sync[5] || model.delay[5] != 1) fail("model did not make lane 5 the read point");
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
  run_ticks(6);
  expect_at_least("rejoin", model.n_rejoin, 1);
  if (!model.in_sync[lane]) fail("model did not rejoin the lane");
endtask

// the read point stays where it was when its lane dies
task automatic test_read_point_dies();
  int skews[NUM_LANES];
  int lane;
  random_skews(skews, 6);
  begin_lanes(skews);
  wait_run();
  run_ticks(3);
  lane = read_point_lane();
  tx[lane].dead = 1'b1;
  run_ticks(10);
  expect_at_least("slip", model.n_slip, 1);
  tx[lane].dead = 1'b0;
  run_ticks(5);
endtask

task automatic test_late_rejoin();
  for (int late = 1; late <= 8; late++) begin
    int skews[NUM_LANES];
    int lane;
    int stretches;
    frame_mods_t mods = no_mods();
    random_skews(skews, 8 - late);
    begin_lanes(skews);
    wait_run();
    run_ticks(3);
    lane = read_point_lane();
    stretches = model.n_stretch;
    mods.idle_before = late;
    set_mods(lane, future_frame(), mods);
    run_ticks(8);
    if (model.n_stretch != stretches + 1 || model.stretch_sizes[$] != late)
      fail($sformatf("model did not stretch by %0d", late));
    if (!model.in_sync[lane] || model.delay[lane] != 1)
      fail($sformatf("model did not make lane %0d the read point", lane));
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
  run_ticks(12);
  expect_at_least("slip", model.n_slip, 3);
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

// with every lane gone, one lane that rejoins sets the tick number alone
task automatic test_lone_rejoin();
  int skews[NUM_LANES];
  frame_mods_t mods = no_mods();
  random_skews(skews, 7);
  begin_lanes(skews);
  wait_run();
  run_ticks(3);
  for (int k = 0; k < NUM_LANES; k++) tx[k].dead = 1'b1;
  run_ticks(4);
  mods.jump = 5;
  set_mods(2, future_frame(), mods);
  tx[2].dead = 1'b0;
  run_ticks(5);
  expect_at_least("adoption", model.n_adopt, 1);
  for (int k = 0; k < NUM_LANES; k++) tx[k].dead = 1'b0;
  run_ticks(6);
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
  int lane;
  random_skews(skews, 7);
  begin_lanes(skews);
  wait_run();
  run_ticks(4);

  to_mid_tick();
  ctrl_rx_lane_en[2] = 1'b0;
  run_ticks(4);
  if (model.in_sync[2]) fail("model kept the disabled lane in sync");
  to_mid_tick();
  ctrl_rx_lane_en[2] = 1'b1;
  run_ticks(4);

  lane = read_point_lane();
  to_mid_tick();
  ctrl_rx_lane_en[lane] = 1'b0;
  run_ticks(3);
  to_mid_tick();
  ctrl_rx_lane_en[lane] = 1'b1;
  run_ticks(4);

  to_mid_tick();
  ctrl_rx_lane_en = '0;
  run_ticks(3);
  to_mid_tick();
  ctrl_rx_lane_en = '1;
  run_ticks(6);
  expect_at_least("rejoin", model.n_rejoin, 10);
  for (int k = 0; k < NUM_LANES; k++)
    if (!model.in_sync[k]) fail($sformatf("model left lane %0d out of sync", k));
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
  run_ticks(8);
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
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
