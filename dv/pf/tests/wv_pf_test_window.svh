class wv_pf_test_window extends wv_pf_test;

  function new();
    super.new("window");
    max_cycles = 300000;
  endfunction

  function int used_at(int offset);
    return env.model.stat($sformatf("used at offset %0d", offset));
  endfunction

  // track frames back to back at one offset from their calo frames
  task steady(int offset, int gap);
    int missing = env.model.stat("track frame missing");
    int used = used_at(offset);
    env.start_traffic(gap, gap, offset, offset);
    env.wait_cycles(WORDS * 24);
    env.settle();
    if (offset >= -17 && offset <= -1) begin
      check(used_at(offset) - used >= 12, $sformatf(
            "window: offset %0d gap %0d, %0d frames used", offset, gap, used_at(offset) - used));
    end else if (gap == 0) begin
      check(env.model.stat("track frame missing") - missing >= 20, $sformatf(
            "window: offset %0d, %0d passes missed their frame",
            offset,
            env.model.stat(
                "track frame missing"
            ) - missing
            ));
    end
  endtask

  // one calo frame and one track frame alone on the lanes
  task isolated(int offset);
    wv_pf_pair pair = env.stim.next_pair();
    longint s = env.base();
    env.place_words(CALO, s, pair.calo, 0);
    env.place_words(TRACK, env.track_start(s, offset), pair.track, 0);
    env.settle();
  endtask

  // tick T's frame ends 18 + b cycles before p_T, the next frame follows back to back, and
  // a third starts back-dated on word k in s = p_T - 2 - a, so the slot under read drops it
  task back_dated_drop(int a, int b, int k);
    wv_pf_pair first = env.stim.next_pair();
    wv_pf_pair second = env.stim.next_pair();
    wv_pf_pair third = env.stim.next_pair();
    longint s = env.base(80);
    longint p = env.pass_start(s);
    longint e_first = p - 19 - b;
    longint s_third = p - 2 - a;
    int dropped = env.model.stat("dropped");
    env.place_words(CALO, s, first.calo, 0);
    env.place_words(TRACK, e_first - 15, first.track, 0);
    env.place_words(TRACK, e_first + 1, second.track, 0);
    env.place_words(TRACK, s_third, third.track, k);
    env.place_words(CALO, s + WORDS, second.calo, 0);
    env.place_words(CALO, s + 2 * WORDS, third.calo, 0);
    env.settle();
    if (s_third + k + 1 >= p) begin
      check(env.model.stat("dropped") == dropped + 1, $sformatf(
            "window: back-dated start on word %0d in s = p - %0d not dropped", k, 2 + a));
    end
  endtask

  // two good copies of tick T's frame with different tracks, so the pass must read the later
  task both_slots(int early_end, int late_end);
    wv_pf_pair pair = env.stim.next_pair();
    wv_pf_frame other = env.stim.track_frame(pair.tick, pair.calo, 1);
    longint s = env.base(90);
    longint p = env.pass_start(s);
    env.place_words(CALO, s, pair.calo, 0);
    env.place_words(TRACK, p - early_end - 15, pair.track, 0);
    env.place_words(TRACK, p - late_end - 15, other, 0);
    env.settle();
  endtask

  virtual task body();
    int both;
    env.stim.realistic_percent = 100;
    env.stim.upstream_percent  = 0;

    // back to back at every offset from one beyond the early edge to two beyond the late edge
    for (int offset = -18; offset <= 1; offset++) steady(offset, 0);
    for (int offset = -18; offset <= 1; offset += 3) steady(offset, 5);

    // skew that changes between ticks, with and without gaps
    env.start_traffic(0, 0, -18, 1);
    env.wait_cycles(WORDS * 300);
    env.settle();
    env.start_traffic(0, 4, -18, 1);
    env.wait_cycles(WORDS * 300);
    env.settle();

    // alone on the lanes, only the late edge counts
    for (int offset = -40; offset <= 3; offset++) isolated(offset);
    for (int offset = -17; offset <= -1; offset++) begin
      check(used_at(offset) > 0, $sformatf("window: no frame used at offset %0d", offset));
    end
    check(used_at(0) == 0 && used_at(1) == 0, "window: a frame past the late edge was used");

    // drops from back-dated starts, and the same starts one cycle later
    for (int b = 0; b < 3; b++) begin
      for (int a = 0; a <= b; a++) begin
        for (int k = a; k <= a + 3; k++) back_dated_drop(a, b, k);
      end
    end
    check(env.model.stat("dropped") >= 9, $sformatf(
          "window: %0d frames dropped", env.model.stat("dropped")));

    // both slots match
    both = env.model.stat("both slots matched");
    both_slots(40, 20);
    both_slots(34, 2);
    both_slots(18, 2);
    check(env.model.stat("both slots matched") == both + 3,
          "window: both slots did not match three times");

    // frames written over before any pass read them
    env.start_traffic(0, 2, -12, -4);
    env.traffic.wrong_tick_percent = 25;
    env.traffic.repeat_percent = 10;
    env.wait_cycles(WORDS * 200);
    env.settle();
    check(env.model.stat("unused") > 10, $sformatf(
          "window: %0d unused frames", env.model.stat("unused")));
    env.check_counters();
  endtask

endclass

initial begin
  static wv_pf_test_window test = new();
  tests.push_back(test);
end
