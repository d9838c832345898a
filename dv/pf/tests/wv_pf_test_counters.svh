class wv_pf_test_counters extends wv_pf_test;

  localparam int SATURATE = TRACK_LOST;

  function new();
    super.new("counters");
    max_cycles = 400000;
  endfunction

  // a calo frame with no valid object, for passes whose objects do not matter
  function wv_pf_frame quiet_calo(bit [15:0] tick);
    wv_pf_frame frame = env.stim.calo_frame(tick, 1);
    bit [11:0] flags = frame.flags();
    for (int k = 0; k < JETS; k++) frame.data[k][30] = 1'b0;
    for (int k = 0; k < CLUSTERS; k++) frame.data[JETS+k][50] = 1'b0;
    flags[5] = 1'b0;
    frame.set_flags(flags);
    frame.seal();
    return frame;
  endfunction

  // the stimulus of one event of the counter from the base cycle s; returns the event's cycle
  function longint plan(int counter, longint s);
    wv_pf_pair pair = env.stim.next_pair();
    int lane = counter inside {TRACK_FRAMES_IN, TRACK_CRC_ERR, TRACK_FRAMING_ERR, TRACK_STRAYS,
                               TRACK_LOST} ? TRACK : CALO;
    wv_pf_frame frame = lane == CALO ? quiet_calo(pair.tick) : pair.track;
    longint p = env.pass_start(s);
    case (counter)
      CALO_FRAMES_IN, TRACK_FRAMES_IN: begin
        void'(env.lanes[lane].place_frame(s, frame));
        return s + 1;
      end
      FRAMES_OUT: begin
        void'(env.calo().place_frame(s, frame));
        return s + WORDS - 1 + env.latency;
      end
      CALO_CRC_ERR, TRACK_CRC_ERR: begin
        void'(env.lanes[lane].place_frame(s, frame, env.stim.make_fault(FAULT_CRC, lane)));
        return s + WORDS;
      end
      CALO_FRAMING_ERR, TRACK_FRAMING_ERR: begin
        wv_pf_fault fault = env.stim.make_fault(FAULT_HOLE, lane);
        fault.hole_word = env.rng.range(1, WORDS - 1);
        void'(env.lanes[lane].place_frame(s, frame, fault));
        return s + WORDS;
      end
      CALO_STRAYS, TRACK_STRAYS: begin
        void'(env.lanes[lane].place_frame(s, frame));
        env.lanes[lane].put(s + WORDS, {4'hF, 60'(env.rng.next64())}, 4'(env.rng.bits(4)));
        return s + WORDS + 1;
      end
      CALO_LOST, TRACK_LOST: begin
        void'(env.lanes[lane].place_frame(s, frame));
        env.lanes[lane].put(s + 5, {4'h0, 60'(env.rng.next64())}, 4'(env.rng.bits(4)));
        return s + 6;
      end
      CALO_UPSTREAM_ERR: begin
        bit [11:0] flags = frame.flags();
        flags[5] = 1'b1;
        frame.set_flags(flags);
        frame.seal();
        void'(env.calo().place_frame(s, frame));
        return s + WORDS;
      end
      TRACK_MISSING: begin
        void'(env.calo().place_frame(s, frame));
        return p;
      end
      NO_VERTEX: begin
        pair.track.data[0][53] = 1'b0;
        pair.track.seal();
        void'(env.calo().place_frame(s, frame));
        void'(env.track().place_frame(env.track_start(s, -9), pair.track));
        return p;
      end
      FAKE_TRACKS: begin
        int j = env.rng.below(TRACKS);
        wv_pf_track_t track;
        for (int k = 0; k < TRACKS; k++) pair.track.data[k][42] = 1'b0;
        track.valid = 1;
        track.pt = env.rng.range(1000, 65535);
        track.eta = env.rng.below(64);
        track.phi = env.rng.below(64);
        track.z0 = 0;
        track.quality = 7;
        track.charge = 0;
        pair.track.data[j][59:0] = encode_track(track);
        pair.track.seal();
        void'(env.calo().place_frame(s, frame));
        void'(env.track().place_frame(env.track_start(s, -9), pair.track));
        return p + j + 6;
      end
      TRACK_DROPPED: begin
        wv_pf_pair second = env.stim.next_pair();
        wv_pf_pair third = env.stim.next_pair();
        void'(env.calo().place_frame(s, pair.calo));
        env.place_words(TRACK, p - 34, pair.track, 0);
        env.place_words(TRACK, p - 18, second.track, 0);
        env.place_words(TRACK, p - 2, third.track, 1);
        return p;
      end
      default: begin
        // TRACK_UNUSED: a good frame that no pass matches is written over two frames later
        wv_pf_pair second = env.stim.next_pair();
        wv_pf_pair third = env.stim.next_pair();
        void'(env.track().place_frame(s, pair.track));
        void'(env.track().place_frame(s + WORDS, second.track));
        void'(env.track().place_frame(s + 2 * WORDS, third.track));
        return s + 2 * WORDS + 1;
      end
    endcase
  endfunction

  task read_at(int counter, int offset);
    bit [31:0] value;
    longint event_cycle;
    env.settle();
    event_cycle = plan(counter, env.base());
    env.wait_until(event_cycle + offset);
    env.read_reg(counter_address(counter), value);
  endtask

  task clear_at(int counter, int offset);
    bit [31:0] value;
    longint event_cycle;
    wv_pf_apb_result_t result;
    env.settle();
    event_cycle = plan(counter, env.base());
    env.wait_until(event_cycle + offset - 1);
    env.write(REG_CTRL, CTRL_COUNT_CLEAR | CTRL_PUPPI_EN, result);
    check(
        result.done == event_cycle + offset, $sformatf(
        "counters: clear completed in cycle %0d, planned for %0d", result.done, event_cycle + offset
        ));
    env.read_reg(counter_address(counter), value);
  endtask

  task saturate();
    bit [31:0] value;
    env.settle();
    while (env.model.counters[SATURATE] < counter_limit(
        SATURATE
    )) begin
      if (env.track().next_free() < env.now() + 256) begin
        repeat (512) env.track().push_word({4'h0, 60'(env.rng.next64())}, 4'(env.rng.bits(4)));
      end
      env.wait_cycles(64);
    end
    env.read_reg(counter_address(SATURATE), value);
    env.wait_cycles(200);
    env.read_reg(counter_address(SATURATE), value);
    env.track().flush();
    env.drain();
    check(env.model.counters[SATURATE] == counter_limit(SATURATE), $sformatf(
          "counters: %s at %0d, not saturated", counter_name(SATURATE), env.model.counters[SATURATE]
          ));
    check(env.model.stat({"saturated ", counter_name(SATURATE)}) == 1,
          "counters: no saturation seen");
  endtask

  virtual task body();
    env.write_setting(TRACK_PT_MAX, 100);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      for (int offset = -1; offset <= 2; offset++) read_at(counter, offset);
      for (int offset = -1; offset <= 1; offset++) clear_at(counter, offset);
      check(env.model.stat({"clear with ", counter_name(counter)}) > 0, $sformatf(
            "counters: no clear in the cycle of a %s event", counter_name(counter)));
    end
    saturate();
    env.check_counters();
  endtask

endclass

initial begin
  static wv_pf_test_counters test = new();
  tests.push_back(test);
end
