// writes on either side of the cycle that decides which tick or frame they apply to
class wv_test_boundaries extends wv_test;

  localparam int SOURCE_TX = 8;

  // row 0 of a lane stream at t - 12, word 0 of the output at t + 22
  localparam int LANE_WORD0 = -12;

  function new();
    super.new("boundaries");
  endfunction

  // the planned t of a tick queued now
  task next_tick(output wv_stim stim);
    stim = new();
    env.queue(stim);
    env.wait_sent(stim);
  endtask

  // a transfer whose access cycle is the given cycle
  task write_at(longint access, string name, bit [31:0] data, output wv_apb_result_t result);
    env.wait_until(access - 1);
    env.apb.write(env.address(name), data, result);
    check(result.done == access, $sformatf(
          "bench: %s write completed in cycle %0d, planned for %0d", name, result.done, access));
  endtask

  // TX_LANE_ID enters the frame built at t + 21
  task lane_id_writes();
    wv_apb_result_t result;
    for (int offset = 18; offset <= 23; offset++) begin
      wv_stim stim;
      next_tick(stim);
      write_at(stim.slot.t_cycle + offset, "TX_LANE_ID", 32'(env.rng.below(16)), result);
      env.wait_cycles(16 * 2);
    end
  endtask

  // LANE_EN sampled with row 15, in cycle t + 2, through a register
  task lane_enable_writes();
    wv_apb_result_t result;
    for (int offset = -1; offset <= 3; offset++) begin
      wv_stim stim;
      int lane = env.rng.range(1, LANES - 1);
      next_tick(stim);
      write_at(stim.slot.t_cycle + offset, "CTRL", 32'hFF & ~(32'h1 << lane), result);
      env.wait_cycles(16 * 2);
      next_tick(stim);
      write_at(stim.slot.t_cycle + env.rng.range(-2, 3), "CTRL", 32'hFF, result);
      env.wait_cycles(16 * 6);
    end
  endtask

  // ARM one cycle before, in and after the cycle of a word 0 of the stream: a word 0 in the access
  // cycle is not recorded
  task spy_arms();
    bit [31:0] value;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] sideband;
    wv_apb_result_t result;
    for (int delta = -1; delta <= 1; delta++) begin
      for (int output_lane = 0; output_lane < 2; output_lane++) begin
        int source = output_lane ? SOURCE_TX : env.rng.below(LANES);
        wv_stim first = new();
        wv_stim second = new();
        wv_stim after = new();
        wv_stim captured;
        wv_frame frame;
        longint word0;
        bit finished = 0;
        string label = $sformatf("spy source %0d armed %0d cycles from a word 0", source, delta);
        env.queue(first);
        env.queue(second);
        env.queue(after);
        env.wait_sent(first);
        word0 = first.slot.t_cycle + (output_lane ? LATENCY : LANE_WORD0);
        write_at(word0 + delta, "SPY_CTRL", {23'h0, 1'b1, 1'b0, 3'd0, 4'(source)}, result);
        captured = delta < 0 ? first : second;
        env.wait_sent(after);
        env.wait_received(second.slot);
        for (int poll = 0; poll < 16 && !finished; poll++) begin
          env.read_reg("SPY_CTRL", value);
          finished = value[17];
          if (!finished) env.wait_cycles(8);
        end
        check(finished, $sformatf("%s: the capture did not finish", label));
        if (output_lane) begin
          check(captured.slot.received && captured.slot.expected != null, $sformatf(
                "%s: no frame for the captured tick", label));
          frame = captured.slot.expected == null ? null : captured.slot.expected.frame;
        end else begin
          frame = lane_frame(source, captured.slot.towers, captured.slot.tick, captured.flags);
        end
        if (frame == null) continue;
        for (int w = 0; w < WORDS; w++) begin
          env.apb.read(env.address("SPY_LO", w), low, result);
          env.apb.read(env.address("SPY_HI", w), high, result);
          env.apb.read(env.address("SPY_SB", w), sideband, result);
          check({high, low} == frame.data[w] && sideband[3:0] == frame.sideband[w], $sformatf(
                "%s: entry %0d holds %08h%08h/%h, expected %016h/%h",
                label,
                w,
                high,
                low,
                sideband[3:0],
                frame.data[w],
                frame.sideband[w]
                ));
        end
      end
    end
  endtask

  // the frames that a stream presents after the given cycle, from the ticks read
  function void frames_after(int source, longint armed, int count, ref wv_frame frames[$]);
    frames.delete();
    foreach (env.model.done[i]) begin
      wv_slot slot = env.model.done[i];
      if (frames.size() == count || slot.dropped && !slot.received) continue;
      if (source == SOURCE_TX) begin
        if (slot.received && slot.arrival > armed) frames.push_back(slot.actual);
      end else if (slot.t_cycle + LANE_WORD0 > armed) begin
        frames.push_back(lane_frame(source, slot.towers, slot.tick, '0));
      end
    end
  endfunction

  task wait_spy_done(string label, output bit [31:0] value);
    bit finished = 0;
    for (int poll = 0; poll < 48 && !finished; poll++) begin
      env.wait_cycles(8);
      env.read_reg("SPY_CTRL", value);
      finished = value[17];
    end
    check(finished, $sformatf("%s: the capture did not finish", label));
  endtask

  task compare_spy(int source, longint armed, int count, string label);
    wv_frame frames[$];
    wv_apb_result_t result;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] sideband;
    frames_after(source, armed, count, frames);
    check(frames.size() == count, $sformatf(
          "%s: %0d frames after cycle %0d", label, frames.size(), armed));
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

  // a write without ARM during a capture changes the register only, and an ARM during a capture
  // restarts it with the source and length written
  task spy_rewrites();
    wv_apb_result_t result;
    wv_apb_result_t restart;
    bit [31:0] value;
    int first = env.rng.below(LANES);
    int second = env.rng.range(0, 15);
    int third = env.rng.chance(50) ? SOURCE_TX : env.rng.below(LANES);
    int frames = env.rng.range(1, 3);
    env.apb.write(env.address("SPY_CTRL"), {23'h0, 1'b1, 1'b0, 3'(2), 4'(first)}, result);
    env.wait_cycles(WORDS + env.rng.range(1, 15));
    env.write_reg("SPY_CTRL", {23'h0, 1'b0, 1'b0, 3'd7, 4'(second)});
    wait_spy_done("write without ARM", value);
    check(value[6:0] == {3'd7, 4'(second)}, $sformatf(
          "SPY_CTRL %08h after a write of source %0d and length 8", value, second));
    compare_spy(first, result.done, 3, "write without ARM");

    env.apb.write(env.address("SPY_CTRL"), {23'h0, 1'b1, 1'b0, 3'd5, 4'(first)}, result);
    env.wait_cycles(WORDS + env.rng.range(1, 15));
    env.apb.write(env.address("SPY_CTRL"), {23'h0, 1'b1, 1'b0, 3'(frames - 1), 4'(third)}, restart);
    wait_spy_done("ARM during a capture", value);
    compare_spy(third, restart.done, frames, "ARM during a capture");
  endtask

  // the spy records the words as read, so a bit error after the CRC shows in the capture
  task spy_bit_error();
    wv_apb_result_t result;
    bit [31:0] value;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] sideband;
    int lane = env.rng.below(LANES);
    int word = env.rng.range(0, 15);
    int position = env.rng.range(0, 59);
    wv_stim first = new();
    wv_stim second = new();
    wv_stim after = new();
    wv_frame frames[2];
    second.fault[lane] = wv_lane_fault::bit_error(word, position);
    env.queue(first);
    env.queue(second);
    env.queue(after);
    env.wait_sent(first);
    env.wait_until(first.slot.t_cycle + LANE_WORD0 - 2);
    env.apb.write(env.address("SPY_CTRL"), {23'h0, 1'b1, 1'b0, 3'd1, 4'(lane)}, result);
    env.wait_sent(after);
    wait_spy_done("bit error", value);
    // the slot holds the towers as read, so the frames come from the stimulus
    frames[0] = lane_frame(lane, first.towers, first.slot.tick, '0);
    frames[1] = lane_frame(lane, second.towers, second.slot.tick, '0);
    wv_env::flip(frames[1], word, position);
    foreach (frames[f]) begin
      for (int w = 0; w < WORDS; w++) begin
        int e = WORDS * f + w;
        env.apb.read(env.address("SPY_LO", e), low, result);
        env.apb.read(env.address("SPY_HI", e), high, result);
        env.apb.read(env.address("SPY_SB", e), sideband, result);
        check({high, low} == frames[f].data[w] && sideband[3:0] == frames[f].sideband[w], $sformatf(
              "lane %0d with a bit error in word %0d: entry %0d holds %08h%08h/%h, expected %016h/%h",
              lane,
              word,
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

  virtual task body();
    wv_coef_set set = new();

    // lane 0 is the latest lane and keeps the read point
    foreach (env.skew[k]) env.skew[k] = env.rng.range(0, 4);
    env.skew[0] = 5;
    set.fill_physical(env.rng);
    env.configure(set);
    env.write_reg("JET_THR", 200);
    env.write_reg("EG_THR", 100);
    env.fill = env.FILL_SPARSE;
    env.start_traffic(16'(env.rng.below(65536)));
    env.wait_cycles(16 * 6);

    lane_id_writes();
    lane_enable_writes();
    if (env.spy_enable) begin
      spy_arms();
      spy_rewrites();
      spy_bit_error();
    end
    env.wait_cycles(16 * 2);
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_boundaries test = new();
  tests.push_back(test);
end
