class wv_chain_test_reload extends wv_chain_test;

  bit feeding;
  int flips[CLASSES];

  function new();
    super.new("reload");
  endfunction

  // shower ticks queued ahead of the lanes for as long as the test runs
  task feed();
    while (feeding) begin
      if (env.trigger.stims.size() < 2) begin
        wv_stim stim = new();
        wv_shower_t placed[$];
        stim.towers = maker.tick(placed);
        env.trigger.queue(stim);
      end
      env.wait_cycles(4);
    end
  endtask

  task random_wait(int low, int high);
    env.wait_cycles(env.trigger.rng.range(low, high));
  endtask

  // first slot of a coming frame, from the frames running back to back
  function longint next_first_slot(longint after);
    longint f = env.model.frames[env.model.frames.size()-1].f;
    while (f < after) f += WORDS;
    return f;
  endfunction

  function wv_chain_frame frame_at(longint f);
    foreach (env.model.frames[i]) if (env.model.frames[i].f == f) return env.model.frames[i];
    return null;
  endfunction

  function bit frame_starts_at(longint f);
    return frame_at(f) != null;
  endfunction

  // a pass threshold that flips the pass bit of the class's first candidate of a coming frame,
  // written with its access cycle at f plus the offset, so the frame shows whether it applied
  task write_flipping_threshold(int cls, int offset);
    int k = cls == CLASS_JET ? 0 : EG_FIRST_WORD;
    longint f = next_first_slot(env.now() + 2);
    wv_chain_frame frame;
    int score;
    int value;
    longint done;
    while (env.now() < f + offset - 2) env.wait_cycles(1);
    frame = frame_at(f);
    check(frame != null, $sformatf("no frame started in cycle %0d, as planned", f));
    if (frame == null || !env.model.early_score(frame, k, score)) return;
    value = score >= env.model.pass_thr_now(cls) ? score + 1 : score;
    env.write_at(f + offset - 1, cls == CLASS_JET ? BDT_JET_PASS_THR : BDT_EG_PASS_THR,
                 32'(value) & 32'h3_FFFF, done);
    check(done == f + offset, $sformatf(
          "pass threshold write completed in cycle %0d, planned for cycle %0d", done, f + offset));
    flips[cls]++;
  endtask

  function bit [31:0] another_shift(int cls);
    return 32'((env.model.shift_now(cls) + env.trigger.rng.range(1, 6)) % 8);
  endfunction

  // a write whose access cycle is the first slot of a coming frame plus the offset
  task write_near_frame(int offset, bit [15:0] addr, bit [31:0] data);
    longint f = next_first_slot(env.now() + 4 - offset);
    longint done;
    env.write_at(f + offset - 1, addr, data, done);
    check(done == f + offset, $sformatf(
          "write of %04h completed in cycle %0d, planned for cycle %0d", addr, done, f + offset));
    while (env.now() <= f + 1) env.wait_cycles(1);
    check(frame_starts_at(f), $sformatf(
          "no frame started in cycle %0d, as planned for the write of %04h", f, addr));
  endtask

  function bit [31:0] threshold_near(int value);
    return 32'(value + env.trigger.rng.range(-400, 400)) & 32'h3_FFFF;
  endfunction

  // frames of each kind that the classifier sent
  function int frames_where(int epoch, bit configured, bit lane_id_error);
    int count = 0;
    foreach (env.model.frames[i]) begin
      wv_chain_frame frame = env.model.frames[i];
      if (!frame.received) continue;
      if ((epoch < 0 || frame.epoch == epoch) && frame.configured == configured &&
          frame.lane_id_error == lane_id_error)
        count++;
    end
    return count;
  endfunction

  virtual task body();
    bit [31:0] status;
    int depth;
    int unconfigured;
    int lane_id_errors;
    int by_epoch[3];
    if (!load_case()) return;
    depth = env.depth;
    configure_trigger();
    start_trigger(16'h6000);
    feeding = 1;
    fork
      feed();
    join_none

    // staging written while unconfigured frames go by, then the first commit in the first slot of
    // a frame, which it applies to
    random_wait(16, 48);
    env.load_forest(forest, 0);
    write_near_frame(0, BDT_CTRL, 32'h1);

    // these wait for the copy of that commit
    env.write(BDT_JET_BIAS, 32'(forest.weights.bias[CLASS_JET] + 300) & 32'hFFFF);
    env.write(BDT_EG_BIAS, 32'(forest.weights.bias[CLASS_EG] - 300) & 32'hFFFF);
    env.read(BDT_STATUS, status);

    // a commit a cycle after a first slot applies from the next frame, one a cycle before it from
    // that frame
    random_wait(32, 48);
    write_near_frame(1, BDT_CTRL, 32'h1);
    env.write(leaf_address(CLASS_EG, 0, 0), 32'(forest.weights.leaf[CLASS_EG][0][0] + 5) & 32'hFFF);
    env.read(BDT_STATUS, status);
    random_wait(32, 48);
    write_near_frame(-1, BDT_CTRL, 32'h1);
    random_wait(32, 48);

    // a frame takes the thresholds and shifts held in f + D + 7, so a write in f + D + 6 applies
    // to it and one in f + D + 7 does not
    for (int i = 0; i < 2; i++) begin
      write_flipping_threshold(CLASS_JET, depth + 6);
      write_flipping_threshold(CLASS_EG, depth + 7);
      write_flipping_threshold(CLASS_JET, depth + 7);
      write_near_frame(depth + 6, BDT_EG_SHIFT, another_shift(CLASS_EG));
      write_near_frame(depth + 7, BDT_JET_SHIFT, another_shift(CLASS_JET));
      write_near_frame(depth + 7, BDT_EG_SHIFT, another_shift(CLASS_EG));
      write_near_frame(depth + 6, BDT_JET_SHIFT, another_shift(CLASS_JET));
    end

    // the trigger processor sends another lane ID, which is an input error until the classifier
    // expects it; the expected lane ID is taken in s + 5 and the output lane ID in c + 2
    random_wait(0, 16);
    env.trigger.write_reg("TX_LANE_ID", 3);
    random_wait(48, 64);
    write_near_frame(5, BDT_RX_LANE_ID, 3);
    env.trigger.write_reg("TX_LANE_ID", 4);
    random_wait(48, 64);
    write_near_frame(4, BDT_RX_LANE_ID, 4);
    write_near_frame(WORDS, BDT_TX_LANE_ID, 12);
    write_near_frame(WORDS + 1, BDT_TX_LANE_ID, 13);
    random_wait(32, 48);
    feeding = 0;
    env.finish();

    unconfigured   = frames_where(0, 0, 0);
    lane_id_errors = frames_where(-1, 1, 1);
    for (int epoch = 1; epoch <= 3; epoch++) begin
      by_epoch[epoch-1] = frames_where(epoch, 1, 0);
      check(by_epoch[epoch-1] > 0, $sformatf("no good frame with epoch %0d", epoch));
    end
    note($sformatf(
         "frames: %0d unconfigured, %0d, %0d and %0d with epochs 1 to 3, %0d lane-ID errors",
         unconfigured,
         by_epoch[0],
         by_epoch[1],
         by_epoch[2],
         lane_id_errors
         ));
    check(unconfigured > 0, "no unconfigured frame before the first commit");
    check(lane_id_errors > 0, "no frame with a lane-ID error");
    check(env.apb.waited > 0, "no classifier write waited for a pending commit");
    check(flips[CLASS_JET] > 0 && flips[CLASS_EG] > 0, $sformatf(
          "pass thresholds flipped %0d jets and %0d e/gamma candidates, expected some of each",
          flips[CLASS_JET],
          flips[CLASS_EG]
          ));
    env.check_registers();
  endtask

endclass

initial begin
  static wv_chain_test_reload test = new();
  tests.push_back(test);
end
