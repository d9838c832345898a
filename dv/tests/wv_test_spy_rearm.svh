// an ARM one or more cycles after a word that the running capture recorded, on the output lane and
// on an input lane, with the capture cut short or just complete
class wv_test_spy_rearm extends wv_align_test;

  localparam int SOURCE_TX = 8;
  localparam int ENTRIES = 128;
  localparam int POLL_LIMIT = 64;

  // word 0 of a lane source at t - 12, of the output lane at t + 22
  localparam int LANE_WORD0 = -12;

  function new();
    super.new("spy_rearm");
  endfunction

  function bit [31:0] control(int source, int frames, bit arm);
    return {23'h0, arm, 1'b0, 3'(frames - 1), 4'(source)};
  endfunction

  function longint word0_cycle(int source, wv_stim stim);
    return stim.slot.t_cycle + (source == SOURCE_TX ? LATENCY : LANE_WORD0);
  endfunction

  // a write whose access cycle is the given cycle
  task write_at(longint access, bit [31:0] data, output wv_apb_result_t result);
    env.wait_until(access - 1);
    env.apb.write(env.address("SPY_CTRL"), data, result);
    check(result.done == access, $sformatf(
          "bench: SPY_CTRL write completed in cycle %0d, planned for %0d", result.done, access));
  endtask

  function wv_stim random_stim();
    wv_stim stim = new();
    stim.towers = new();
    stim.towers.fill_random(env.rng, 0, RAW_MAX);
    stim.flags = 12'(env.rng.below(4096));
    return stim;
  endfunction

  // the frame of a tick as the bench saw it on tx_data, or as it sent it on the lane
  function bit stream_frame(int source, wv_stim stim, output wv_frame frame, output longint start);
    frame = null;
    start = -1;
    if (source != SOURCE_TX) begin
      frame = lane_frame(source, stim.towers, stim.slot.tick, stim.flags);
      start = word0_cycle(source, stim);
      return 1;
    end
    foreach (env.gt.received_frames[i]) begin
      if (env.gt.received_frames[i].tick() == stim.slot.tick) begin
        frame = env.gt.received_frames[i];
        start = env.gt.received_starts[i];
      end
    end
    return frame != null;
  endfunction

  task wait_done(string label);
    bit [31:0] value;
    bit finished = 0;
    for (int poll = 0; poll < POLL_LIMIT && !finished; poll++) begin
      env.wait_cycles(8);
      env.read_reg("SPY_CTRL", value);
      finished = value[17];
    end
    check(finished && !value[16], $sformatf("%s: SPY_CTRL %08h, the capture did not finish", label,
                                           value));
  endtask

  // eight frames of another lane, so that no entry holds a word of the stream under test
  task prime(int source);
    wv_apb_result_t result;
    env.apb.write(env.address("SPY_CTRL"), control(source, 8, 1), result);
    wait_done($sformatf("lane %0d filling the entries", source));
  endtask

  // capture 1 from the frame after the first ARM; its word number entry is presented in cycle c,
  // and the second ARM, of one frame, has its access cycle in c + delta
  task rearm(int source, int frames, int entry, int delta);
    string label = $sformatf("source %0d, %0d frames, entry %0d, ARM %0d cycles later", source,
                             frames, entry, delta);
    wv_stim stims[$];
    wv_apb_result_t result;
    longint first_arm;
    longint presented;
    longint second_arm;
    int entry_frame = entry / WORDS;
    int second_frame;
    wv_frame frame;
    longint start;
    bit [63:0] expected_data[ENTRIES];
    bit [3:0] expected_sideband[ENTRIES];
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] sideband;
    bit [31:0] value;
    bit [63:0] older_data;
    bit [3:0] older_sideband;
    bit older_known;

    prime((source + 1) % LANES);
    older_known = env.model.spy.entry(entry, older_data, older_sideband);
    for (int i = 0; i < frames + 4; i++) begin
      stims.push_back(random_stim());
      env.queue(stims[i]);
    end

    // first ARM in the middle of the frame before
    env.wait_sent(stims[0]);
    first_arm = word0_cycle(source, stims[0]) + WORDS / 2;
    write_at(first_arm, control(source, frames, 1), result);

    // second ARM timed from the word that capture 1 records as entry
    env.wait_sent(stims[1+entry_frame]);
    presented = word0_cycle(source, stims[1+entry_frame]) + entry % WORDS;
    second_arm = presented + delta;
    write_at(second_arm, control(source, 1, 1), result);
    wait_done(label);

    // capture 2 takes the first frame whose word 0 comes after the second ARM
    second_frame = -1;
    for (int f = entry_frame + 1; f < frames + 3 && second_frame < 0; f++) begin
      env.wait_sent(stims[1+f]);
      if (word0_cycle(source, stims[1+f]) > second_arm) second_frame = f;
    end
    check(second_frame >= 0, $sformatf("bench: %s, no frame after the second ARM", label));
    if (second_frame < 0) return;
    env.wait_received(stims[1+second_frame].slot);

    // expected words, from what the bench saw on tx_data or sent on the lane
    for (int f = 0; f <= entry_frame; f++) begin
      bit found = stream_frame(source, stims[1+f], frame, start);
      check(found, $sformatf("%s: no frame of tick %0d on the stream", label,
                             stims[1+f].slot.tick));
      if (!found) return;
      if (f == 0) begin
        check(start > first_arm && start <= first_arm + WORDS, $sformatf(
              "bench: %s, capture 1 starts in cycle %0d, first ARM in %0d", label, start, first_arm
              ));
      end
      if (f == entry_frame) begin
        check(start + entry % WORDS == presented, $sformatf(
              "bench: %s, entry %0d presented in cycle %0d, planned for %0d", label, entry,
              start + entry % WORDS, presented));
      end
      for (int w = 0; w < WORDS; w++) begin
        expected_data[WORDS*f+w] = frame.data[w];
        expected_sideband[WORDS*f+w] = frame.sideband[w];
      end
    end
    if (source != SOURCE_TX) begin
      for (int f = 0; f <= entry_frame; f++) begin
        wv_slot slot = stims[1+f].slot;
        check(slot.finished && !slot.lane_fail[source], $sformatf(
              "%s: lane %0d did not pass tick %0d", label, source, slot.tick));
      end
    end
    if (!stream_frame(source, stims[1+second_frame], frame, start)) begin
      check(0, $sformatf("%s: no frame for capture 2", label));
      return;
    end
    for (int w = 0; w < WORDS; w++) begin
      expected_data[w] = frame.data[w];
      expected_sideband[w] = frame.sideband[w];
    end
    check(older_known && {older_data, older_sideband} !=
          {expected_data[entry], expected_sideband[entry]}, $sformatf(
          "bench: %s, entry %0d held the same word before the capture", label, entry));

    // every entry is read, so the model checks the older ones too
    env.read_reg("SPY_CTRL", value);
    check(value == (control(source, 1, 0) | 32'h0002_0000), $sformatf(
          "%s: SPY_CTRL %08h after capture 2", label, value));
    for (int e = 0; e < ENTRIES; e++) begin
      env.apb.read(env.address("SPY_LO", e), low, result);
      check(!result.slverr, $sformatf("%s: SPY_LO[%0d] answered PSLVERR", label, e));
      env.apb.read(env.address("SPY_HI", e), high, result);
      check(!result.slverr, $sformatf("%s: SPY_HI[%0d] answered PSLVERR", label, e));
      env.apb.read(env.address("SPY_SB", e), sideband, result);
      check(!result.slverr, $sformatf("%s: SPY_SB[%0d] answered PSLVERR", label, e));
      if (e > entry) continue;
      check({high, low} == expected_data[e] && sideband == {28'h0, expected_sideband[e]}, $sformatf(
            "%s: entry %0d holds %08h%08h/%h, expected %016h/%h of capture %0d", label, e, high,
            low, sideband, expected_data[e], expected_sideband[e], e < WORDS ? 2 : 1));
    end
  endtask

  // without the spy buffer the same timed writes and the reads answer with PSLVERR
  task stripped(int source);
    wv_stim stims[$];
    wv_apb_result_t result;
    bit [31:0] value;
    longint presented;
    int entries[3] = '{0, 31, 71};
    for (int i = 0; i < 6; i++) begin
      stims.push_back(random_stim());
      env.queue(stims[i]);
    end
    env.wait_sent(stims[0]);
    write_at(word0_cycle(source, stims[0]) + WORDS / 2, control(source, 8, 1), result);
    check(result.slverr, $sformatf("source %0d: ARM without the spy buffer, no PSLVERR", source));
    env.wait_sent(stims[5]);
    presented = word0_cycle(source, stims[5]) + 7;
    write_at(presented + 1, control(source, 1, 1), result);
    check(result.slverr, $sformatf("source %0d: second ARM without the spy buffer, no PSLVERR",
                                   source));
    env.apb.read(env.address("SPY_CTRL"), value, result);
    check(result.slverr && value == '0, $sformatf(
          "read of SPY_CTRL without the spy buffer: pslverr %0d, %08h", result.slverr, value));
    foreach (entries[i]) begin
      env.apb.read(env.address("SPY_LO", entries[i]), value, result);
      check(result.slverr, $sformatf("read of SPY_LO[%0d] without the spy buffer, no PSLVERR",
                                     entries[i]));
      env.apb.read(env.address("SPY_SB", entries[i]), value, result);
      check(result.slverr, $sformatf("read of SPY_SB[%0d] without the spy buffer, no PSLVERR",
                                     entries[i]));
    end
  endtask

  virtual task body();
    int skews[LANES];
    int lane = env.rng.below(LANES);
    bit [31:0] value;
    foreach (skews[k]) skews[k] = env.rng.range(0, 8);
    begin_run(skews);
    env.fill = env.FILL_RANDOM;
    env.start_traffic(16'(env.rng.below(65536)));
    env.wait_cycles(16 * 6);

    if (!env.spy_enable) begin
      env.read_reg("BUILD", value);
      check(value[1] == 1'b0, $sformatf("BUILD %08h shows the spy buffer", value));
      stripped(SOURCE_TX);
      stripped(lane);
      end_run();
      return;
    end

    // cut short after entry 71, and complete at entry 31
    rearm(SOURCE_TX, 8, 71, 1);
    rearm(SOURCE_TX, 2, 31, 1);
    rearm(lane, 8, 71, 1);
    rearm(lane, 2, 31, 1);

    // an ARM further from the word
    rearm(SOURCE_TX, 8, 71, 2);
    rearm((lane + 3) % LANES, 8, 71, 3);
    expect_model(env.align.slips[lane] == 0 && slips() == 0, "no lane slipped");
    end_run();
  endtask

endclass

initial begin
  static wv_test_spy_rearm test = new();
  tests.push_back(test);
end
