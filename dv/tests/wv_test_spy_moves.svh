// eight-frame spy captures across a stretch and across a skip of the read point
class wv_test_spy_moves extends wv_align_test;

  localparam int SOURCE_TX = 8;
  localparam int FRAMES = 8;
  localparam int LANE_ROW0 = -12;
  localparam int DELAYED = 9;

  function new();
    super.new("spy_moves");
  endfunction

  // the frames that the stream presents after the access cycle of the ARM write
  function void expected_frames(int source, longint armed, ref wv_frame frames[$],
                                output bit moved);
    frames.delete();
    moved = 0;
    foreach (env.model.done[i]) begin
      wv_slot slot = env.model.done[i];
      if (frames.size() == FRAMES || slot.dropped && !slot.received) continue;
      if (source == SOURCE_TX) begin
        if (!slot.received || slot.arrival <= armed) continue;
        frames.push_back(slot.actual);
      end else begin
        if (slot.t_cycle + LANE_ROW0 <= armed) continue;
        frames.push_back(lane_frame(source, slot.towers, slot.tick, '0));
      end
      if (frames.size() > 1 && (slot.stretched || slot.moved)) moved = 1;
    end
  endfunction

  task capture(int source, longint arm_at, string label);
    wv_apb_result_t result;
    wv_frame frames[$];
    bit [31:0] value;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] sideband;
    bit finished = 0;
    bit moved;
    env.wait_until(arm_at - 1);
    env.apb.write(env.address("SPY_CTRL"), {23'h0, 1'b1, 1'b0, 3'(FRAMES - 1), 4'(source)}, result);
    for (int poll = 0; poll < 48 && !finished; poll++) begin
      env.wait_cycles(8);
      env.read_reg("SPY_CTRL", value);
      finished = value[17];
    end
    check(finished, $sformatf("%s: the capture did not finish", label));
    expected_frames(source, result.done, frames, moved);
    check(frames.size() == FRAMES, $sformatf(
          "%s: %0d frames after the arm in cycle %0d", label, frames.size(), result.done));
    check(moved, $sformatf("scenario: %s, the read point did not move inside the capture", label));
    foreach (frames[f]) begin
      for (int w = 0; w < WORDS; w++) begin
        int e = WORDS * f + w;
        env.apb.read(env.address("SPY_LO", e), low, result);
        env.apb.read(env.address("SPY_HI", e), high, result);
        env.apb.read(env.address("SPY_SB", e), sideband, result);
        check({high, low} == frames[f].data[w] && sideband[3:0] == frames[f].sideband[w], $sformatf(
              "%s: entry %0d holds %08h%08h/%h, expected %016h/%h",
              label,
              e,
              high,
              low,
              sideband[3:0],
              frames[f].data[w],
              frames[f].sideband[w]
              ));
      end
    end
  endtask

  // a lane falls behind by a few cycles in tick D and stretches the read point before D + 2, so a
  // capture armed in D - 4 to D - 1 holds the stretched frame after its first one
  task stretch(int source);
    int skews[LANES];
    int late = env.rng.range(1, 5);
    int lane = env.rng.range(1, LANES - 1);
    int armed_in = env.rng.range(DELAYED - 4, DELAYED - 1);
    wv_stim stims[$];
    foreach (skews[k]) skews[k] = env.rng.range(0, 8 - late);
    skews[0] = 8 - late;
    skews[lane] = 8 - late;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 32; i++)
      stims.push_back(stim_with(i == DELAYED ? lane : -1, delay_fault(late)));
    foreach (stims[i]) env.queue(stims[i]);
    env.wait_sent(stims[armed_in]);
    capture(source == LANES ? SOURCE_TX : (lane + 1 + env.rng.below(LANES - 1)) % LANES,
            stims[armed_in].slot.t_cycle + env.rng.range(-10, 10), $sformatf("stretch by %0d", late
            ));
    env.wait_sent(stims[31]);
    settle();
    expect_model(env.align.stretches == 1, "one stretch");
    end_run();
  endtask

  // the read-point lane dies for good, and the read point moves back by a skipped tick
  task skip(int source);
    int skews[LANES];
    int lane = env.rng.below(LANES);
    int armed_in = env.rng.range(3, 6);
    wv_stim stims[$];
    foreach (skews[k]) skews[k] = env.rng.range(0, 5);
    skews[lane] = 7;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 24; i++) stims.push_back(stim_with(i >= 6 ? lane : -1, dead_fault()));
    foreach (stims[i]) env.queue(stims[i]);
    env.wait_sent(stims[armed_in]);
    capture(source == LANES ? SOURCE_TX : (lane + 1 + env.rng.below(LANES - 1)) % LANES,
            stims[armed_in].slot.t_cycle + env.rng.range(-10, 10), "skip");
    env.wait_sent(stims[23]);
    settle();
    expect_model(env.align.skips == 1, "one skip");
    end_run();
  endtask

  virtual task body();
    if (!env.spy_enable) return;
    stretch(LANES);
    stretch(0);
    skip(LANES);
    skip(0);
  endtask

endclass

initial begin
  static wv_test_spy_moves test = new();
  tests.push_back(test);
end
