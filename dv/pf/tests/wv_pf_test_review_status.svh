`include "wv_pf_review_base.svh"

class wv_pf_test_review_status extends wv_pf_review_test;

  // frames and passes of the scenario
  longint frame_s[$];
  longint frame_f[$];
  bit frame_good[$];
  bit [15:0] frame_tick[$];
  longint pass_p[$];
  bit [15:0] pass_tick[$];

  // what the slot rules give up to the cycle asked for
  int read_by[$];
  int unused;

  function new();
    super.new("review_status");
    max_cycles = 100000;
  endfunction

  function void plan_clear();
    frame_s.delete();
    frame_f.delete();
    frame_good.delete();
    frame_tick.delete();
    pass_p.delete();
    pass_tick.delete();
  endfunction

  function void plan_frame(longint s, int first, bit good, bit [15:0] tick);
    frame_s.push_back(s);
    frame_f.push_back(s + first);
    frame_good.push_back(good);
    frame_tick.push_back(tick);
  endfunction

  function void plan_pass(longint p, bit [15:0] tick);
    pass_p.push_back(p);
    pass_tick.push_back(tick);
  endfunction

  // STATUS held in cycle n, stepping the slot rules from the first cycle out of reset; a pass
  // sees the states of its start cycle, and a write that starts in the cycle of a read clears it
  function bit [31:0] slots_at(longint n);
    int state[2] = '{0, 0};
    bit good[2] = '{0, 0};
    bit read[2] = '{0, 0};
    int holds[2] = '{-1, -1};
    int slot_of[$];
    int turn = 0;
    unused = 0;
    read_by.delete();
    foreach (pass_p[i]) read_by.push_back(-1);
    foreach (frame_s[k]) slot_of.push_back(-1);
    for (longint t = env.normal_from; t < n; t++) begin
      int selected = -1;

      // pass selection
      foreach (pass_p[i]) begin
        if (pass_p[i] == t) begin
          bit match[2];
          for (int x = 0; x < 2; x++) begin
            match[x] = holds[x] >= 0 && state[x] == 2 && good[x] && !read[x] &&
                frame_tick[holds[x]] == pass_tick[i];
          end
          if (match[0] && match[1]) selected = 1 - turn;
          else if (match[0]) selected = 0;
          else if (match[1]) selected = 1;
          if (selected >= 0) read_by[i] = holds[selected];
        end
      end
      if (selected >= 0) read[selected] = 1;

      // write start in f + 1
      foreach (frame_f[k]) begin
        if (frame_f[k] + 1 == t) begin
          int x = turn;
          if (state[x] == 2 && good[x] && !read[x]) unused++;
          state[x] = 1;
          good[x] = 0;
          read[x] = 0;
          holds[x] = k;
          slot_of[k] = x;
          turn = 1 - x;
        end
      end

      // complete from s + 17
      foreach (frame_s[k]) begin
        if (frame_s[k] + 16 == t && slot_of[k] >= 0 && holds[slot_of[k]] == k) begin
          state[slot_of[k]] = 2;
          good[slot_of[k]]  = frame_good[k];
        end
      end
    end
    return {23'h0, 1'(turn), read[1], good[1], 2'(state[1]), read[0], good[0], 2'(state[0])};
  endfunction

  function wv_pf_frame frame_read(int pass, wv_pf_frame tracks[$]);
    if (read_by[pass] < 0) return null;
    return tracks[read_by[pass]];
  endfunction

  // tick T's frame at the early edge and frames back to back behind it, so the frame of T + 2
  // starts to be written to T's slot in p_T, the cycle in which the pass of T selects that slot;
  // no pass reads it before a later frame writes over it
  task early_edge(int offset);
    string what = $sformatf("review_status: early edge, STATUS in p + %0d", offset);
    bit [15:0] tick = 16'(env.rng.next64());
    int early = used_at(-17);
    int unused_seen = env.model.stat("unused");
    wv_pf_frame calo[$];
    wv_pf_frame tracks[$];
    longint s;
    longint p;
    bit [31:0] value;
    fresh();
    plan_clear();
    s = env.base(80);
    p = env.pass_start(s);
    for (int k = 0; k < 2; k++) begin
      calo.push_back(quiet_calo(tick + 16'(k)));
      void'(env.calo().place_frame(s + WORDS * k, calo[k]));
      plan_pass(p + WORDS * k, tick + 16'(k));
    end
    for (int k = 0; k < 5; k++) begin
      tracks.push_back(track_frame(tick + 16'(k)));
      void'(place(tracks[k], p - 18 + WORDS * k));
      plan_frame(p - 33 + WORDS * k, 0, 1, tick + 16'(k));
    end
    expect_status(what, p + offset, slots_at(p + offset));
    env.settle();

    value = slots_at(env.now() + 1);
    check(read_by[0] == 0 && frame_f[2] + 1 == p && read_by[1] == 1 && unused == 1, {
          what, ": slot plan differs from the scenario"});
    expect_pass({what, ", tick T"}, calo[0], s + 15, frame_read(0, tracks));
    expect_pass({what, ", tick T + 1"}, calo[1], s + 31, frame_read(1, tracks));
    expect_status({what, ", at the end"}, env.now() + 1, value);
    expect_counter(what, TRACK_UNUSED, unused);
    expect_counter(what, TRACK_MISSING, 0);
    check(used_at(-17) == early + 2, {what, ": frames not read at the early edge"});
    check(env.model.stat("unused") == unused_seen + 1, {what, ": no frame counted unused"});
  endtask

  // a frame back-dated on word first (14 or 15) with word-0 slot s; the slot it is written to is
  // empty (prior 0), holds a good frame no pass read (1), or one a pass read (2)
  task back_dated(int first, int prior, int offset);
    string what = $sformatf(
        "review_status: back-dated on word %0d over %s slot, STATUS in s + %0d",
        first,
        prior == 0 ? "an empty" : prior == 1 ? "an unread" : "a read",
        offset
    );
    bit [15:0] tick = 16'(env.rng.next64());
    int back_dated_seen = env.model.stat("track back-dated");
    wv_pf_frame calo;
    wv_pf_frame tracks[$];
    longint s;
    bit [31:0] value;
    fresh();
    plan_clear();
    s = env.base(100);
    for (int k = 0; k < 3; k++) tracks.push_back(track_frame(tick + 16'(k)));
    if (prior > 0) begin
      void'(place(tracks[0], s - 25));
      void'(place(tracks[1], s - 9));
      plan_frame(s - 40, 0, 1, tick);
      plan_frame(s - 24, 0, 1, tick + 1);
    end
    if (prior == 2) begin
      calo = quiet_calo(tick);
      void'(env.calo().place_frame(s - 34 - env.track_wait, calo));
      plan_pass(env.pass_start(s - 34 - env.track_wait), tick);
    end
    env.place_words(TRACK, s, tracks[2], first);
    plan_frame(s, first, 0, tick + 2);
    expect_status(what, s + offset, slots_at(s + offset));
    env.settle();

    value = slots_at(env.now() + 1);
    check(unused == (prior == 1) && (prior != 2 || read_by[0] == 0), {
          what, ": slot plan differs from the scenario"});
    if (prior == 2) begin
      wv_pf_frame read = frame_read(0, tracks);
      expect_pass({what, ", pass of the earlier frame"}, calo, s - 19 - env.track_wait, read);
    end
    expect_status({what, ", at the end"}, env.now() + 1, value);
    expect_counter(what, TRACK_UNUSED, unused);
    expect_counter(what, TRACK_FRAMING_ERR, 1);
    check(env.model.stat("track back-dated") == back_dated_seen + 1, {what, ": frame not back-dated"
          });
  endtask

  virtual task body();
    int offsets[7] = '{-1, 0, 1, 2, 3, 16, 17};
    fork
      watch_tx();
    join_none
    foreach (offsets[i]) early_edge(offsets[i]);
    for (int first = 14; first <= 15; first++) begin
      for (int prior = 0; prior < 3; prior++) begin
        for (int offset = 15; offset <= 18; offset++) back_dated(first, prior, offset);
      end
    end
    env.settle();
    env.check_counters();
  endtask

endclass

initial begin
  static wv_pf_test_review_status test = new();
  tests.push_back(test);
end
