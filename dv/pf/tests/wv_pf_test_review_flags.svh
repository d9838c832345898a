`include "wv_pf_review_base.svh"

class wv_pf_test_review_flags extends wv_pf_review_test;

  function new();
    super.new("review_flags");
    max_cycles = 100000;
  endfunction

  function int stat(string what);
    return env.model.stat(what);
  endfunction

  function void send_calo(longint s, wv_pf_frame frames[$]);
    foreach (frames[k]) void'(env.calo().place_frame(s + WORDS * k, frames[k]));
  endfunction

  // tick T's frame at the early edge, then a broken frame ending in p_T - 2, the one cycle that
  // the error ranges of T and T + 1 share; it carries tick T + 1, or tick T when earlier is set
  task shared_cycle(bit earlier);
    string what = $sformatf(
        "review_flags: broken frame of tick %s in p_T - 2", earlier ? "T" : "T + 1"
    );
    bit [15:0] tick = 16'(env.rng.next64());
    int flagged = stat("track input error flagged");
    wv_pf_frame calo[$];
    wv_pf_frame tracks[$];
    longint s;
    longint p;
    fresh();
    s = env.base(80);
    p = env.pass_start(s);
    for (int k = 0; k < 3; k++) begin
      calo.push_back(quiet_calo(tick + 16'(k)));
      tracks.push_back(track_frame(tick + 16'(k)));
    end
    send_calo(s, calo);
    void'(place(tracks[0], p - 18));
    void'(place(earlier ? track_frame(tick) : tracks[1], p - 2, track_fault(FAULT_CRC)));
    bad_ends.push_back(p - 2);
    void'(place(tracks[2], p + 30));
    env.settle();

    expect_pass({what, ", tick T"}, calo[0], s + 15, tracks[0]);
    expect_pass({what, ", tick T + 1"}, calo[1], s + 31, null);
    expect_pass({what, ", tick T + 2"}, calo[2], s + 47, tracks[2]);
    expect_counter(what, TRACK_MISSING, 1);
    expect_counter(what, TRACK_CRC_ERR, 1);
    expect_counter(what, TRACK_UNUSED, 0);
    expect_counter(what, NO_VERTEX, int'(no_vertex(tracks[0])) + int'(no_vertex(tracks[2])));
    check(stat("track input error flagged") == flagged + 1, {what, ": bit 3 case not reached"});
  endtask

  // the broken first copy of T + 1's frame ends in p_T - 2 and the good copy at T + 1's late edge,
  // so T has no frame and T + 1 reads one with the broken frame in its range
  task good_after_broken();
    string what = "review_flags: good frame of T + 1 after a broken copy in p_T - 2";
    bit [15:0] tick = 16'(env.rng.next64());
    wv_pf_frame calo[$];
    wv_pf_frame tracks[$];
    longint s;
    longint p;
    fresh();
    s = env.base(80);
    p = env.pass_start(s);
    for (int k = 0; k < 3; k++) begin
      calo.push_back(quiet_calo(tick + 16'(k)));
      tracks.push_back(track_frame(tick + 16'(k)));
    end
    send_calo(s, calo);
    void'(place(tracks[1], p - 2, track_fault(FAULT_CRC)));
    bad_ends.push_back(p - 2);
    void'(place(tracks[1], p + 14));
    void'(place(tracks[2], p + 30));
    env.settle();

    expect_pass({what, ", tick T"}, calo[0], s + 15, null);
    expect_pass({what, ", tick T + 1"}, calo[1], s + 31, tracks[1]);
    expect_pass({what, ", tick T + 2"}, calo[2], s + 47, tracks[2]);
    expect_counter(what, TRACK_MISSING, 1);
    expect_counter(what, TRACK_UNUSED, 0);
  endtask

  // one bad frame alone, ending d cycles before the pass start of the middle of three ticks
  task error_range(int d);
    string what = $sformatf("review_flags: bad frame alone in p - %0d", d);
    bit [15:0] tick = 16'(env.rng.next64());
    int flagged = stat("track input error flagged");
    int expected = 0;
    int kind = env.rng.below(3);
    wv_pf_frame calo[$];
    wv_pf_fault broken;
    longint s;
    longint p;
    fresh();
    s = env.base(80);
    p = env.pass_start(s);
    for (int k = 0; k < 3; k++) calo.push_back(quiet_calo(tick + 16'(k)));
    send_calo(s, calo);
    case (kind)
      0: broken = track_fault(FAULT_CRC);
      1: broken = track_fault(FAULT_HOLE);
      default: broken = track_fault(FAULT_LANE_ID);
    endcase
    void'(place(track_frame(tick + 1), p + WORDS - d, broken));
    bad_ends.push_back(p + WORDS - d);
    env.settle();

    for (int k = 0; k < 3; k++) begin
      expect_pass($sformatf("%s, tick %0d of 3", what, k + 1), calo[k], s + WORDS * k + 15, null);
      if (error_near(p + WORDS * k)) expected++;
    end
    expect_counter(what, TRACK_MISSING, 3);
    expect_counter(what, broken.kind == FAULT_CRC ? TRACK_CRC_ERR : TRACK_FRAMING_ERR, 1);
    check(stat("track input error flagged") == flagged + expected, {
          what, ": model flagged another number of passes"});
  endtask

  // T's frame is read while a back-dated frame starting on word first is dropped from its slot;
  // T + 1 finds only a frame of another tick, so the dropped frame alone sets its bit 3
  task dropped(int first);
    string what = $sformatf("review_flags: dropped frame back-dated on word %0d", first);
    bit [15:0] tick = 16'(env.rng.next64());
    int drops = stat("dropped");
    int flagged = stat("track input error flagged");
    wv_pf_frame calo[$];
    wv_pf_frame own;
    longint s;
    longint p;
    fresh();
    s = env.base(80);
    p = env.pass_start(s);
    for (int k = 0; k < 3; k++) calo.push_back(quiet_calo(tick + 16'(k)));
    send_calo(s, calo);
    own = track_frame(tick);
    void'(place(own, p - 20));
    void'(place(track_frame(tick + 16'h8000), p - 4));
    env.place_words(TRACK, p - 2, track_frame(tick + 1), first);
    bad_ends.push_back(p + 13);
    env.settle();

    expect_pass({what, ", tick T"}, calo[0], s + 15, own);
    expect_pass({what, ", tick T + 1"}, calo[1], s + 31, null);
    expect_pass({what, ", tick T + 2"}, calo[2], s + 47, null);
    expect_counter(what, TRACK_FRAMES_IN, 3);
    expect_counter(what, TRACK_DROPPED, 1);
    expect_counter(what, TRACK_FRAMING_ERR, 1);
    expect_counter(what, TRACK_MISSING, 2);
    expect_counter(what, TRACK_UNUSED, 0);
    check(stat("dropped") == drops + 1, {what, ": no drop"});
    check(stat("track input error flagged") == flagged + 1, {what, ": bit 3 case not reached"});
  endtask

  // bit b of the tick number in calo word 3 flipped after the CRC, with the frames of the true
  // tick and of the tick the flipped number names both complete at the pass start
  task calo_tick_flipped(int b);
    string what = $sformatf("review_flags: calo tick bit %0d flipped", b);
    bit [15:0] tick = 16'(env.rng.next64()) & ~(16'h1 << b);
    bit [15:0] named = tick ^ (16'h1 << b);
    int errors = stat("calo CRC error");
    wv_pf_frame calo[$];
    wv_pf_frame sent;
    wv_pf_frame next;
    longint s;
    longint p;
    fresh();
    s = env.base(80);
    p = env.pass_start(s);
    calo.push_back(busy_calo(tick));
    calo.push_back(quiet_calo(tick + 1));
    sent = calo[0].copy();
    sent.sideband[3][b] ^= 1'b1;
    void'(env.calo().place_frame(s, sent));
    void'(env.calo().place_frame(s + WORDS, calo[1]));
    next = track_frame(tick + 1);
    void'(place(track_frame(tick), p - 18));

    // flipping bit 0 of an even tick names T + 1, whose frame then serves both
    if (named == tick + 1) begin
      void'(place(next, p - 2));
    end else begin
      void'(place(track_frame(named), p - 2));
      void'(place(next, p + 14));
    end
    env.settle();

    check(sent.tick() == named && !sent.crc_ok(), {what, ": calo frame not changed as planned"});
    expect_pass({what, ", broken calo frame"}, sent, s + 15, null, 1);
    expect_pass({what, ", next tick"}, calo[1], s + 31, next);
    expect_counter(what, CALO_CRC_ERR, 1);
    expect_counter(what, TRACK_MISSING, 0);
    expect_counter(what, NO_VERTEX, no_vertex(next));
    expect_counter(what, TRACK_UNUSED, named == tick + 1 ? 0 : 1);
    check(stat("calo CRC error") == errors + 1, {what, ": no calo CRC error"});
  endtask

  // a calo CRC error with its own track frame of tracks above TRACK_PT_MAX, then a good calo
  // frame with the same kind of frame, whose tracks are all fakes
  task calo_error_fakes();
    string what = "review_flags: calo CRC error and tracks above TRACK_PT_MAX";
    bit [15:0] tick = 16'(env.rng.next64());
    int fake_count = stat("fakes");
    wv_pf_frame calo[$];
    wv_pf_frame tracks[$];
    wv_pf_fault broken = env.stim.make_fault(FAULT_CRC, CALO);
    longint s;
    longint p;
    fresh();
    env.write_setting(TRACK_PT_MAX, 100);
    pt_max = 100;
    s = env.base(80);
    p = env.pass_start(s);
    calo.push_back(busy_calo(tick));
    calo.push_back(quiet_calo(tick + 1));
    for (int k = 0; k < 2; k++) tracks.push_back(track_frame(tick + 16'(k), 101, 65535, 100, 1));
    broken.flip_bit = env.rng.below(60);
    void'(env.calo().place_frame(s, calo[0], broken));
    void'(env.calo().place_frame(s + WORDS, calo[1]));
    void'(place(tracks[0], p - 9));
    void'(place(tracks[1], p + 7));
    env.settle();

    check(fakes(tracks[0]) == TRACKS && fakes(tracks[1]) == TRACKS, {
          what, ": tracks not all above TRACK_PT_MAX"});
    expect_pass({what, ", broken calo frame"}, calo[0], s + 15, null, 1);
    expect_pass({what, ", next tick"}, calo[1], s + 31, tracks[1]);
    expect_counter(what, FAKE_TRACKS, fakes(tracks[1]));
    expect_counter(what, CALO_CRC_ERR, 1);
    expect_counter(what, TRACK_MISSING, 0);
    check(stat("fakes") == fake_count + TRACKS, {what, ": fakes of the good tick not counted"});
  endtask

  // calo tick numbers T, T + 1, T + 1, T + 2 with track frames at the late edge
  task repeated_tick();
    string what = "review_flags: calo tick repeated, frames at the late edge";
    bit [15:0] tick = 16'(env.rng.next64());
    int missing = stat("track frame missing");
    int vertices;
    wv_pf_frame calo[$];
    wv_pf_frame tracks[$];
    longint s;
    longint p;
    fresh();
    s = env.base(80);
    p = env.pass_start(s);
    calo.push_back(quiet_calo(tick));
    calo.push_back(quiet_calo(tick + 1));
    calo.push_back(quiet_calo(tick + 1));
    calo.push_back(quiet_calo(tick + 2));
    for (int k = 0; k < 3; k++) tracks.push_back(track_frame(tick + 16'(k)));
    send_calo(s, calo);
    void'(place(tracks[0], p - 2));
    void'(place(tracks[1], p + 14));
    void'(place(tracks[2], p + 46));
    env.settle();

    expect_pass({what, ", first pass"}, calo[0], s + 15, tracks[0]);
    expect_pass({what, ", second pass"}, calo[1], s + 31, tracks[1]);
    expect_pass({what, ", third pass"}, calo[2], s + 47, null);
    expect_pass({what, ", fourth pass"}, calo[3], s + 63, tracks[2]);
    expect_counter(what, TRACK_MISSING, 1);
    expect_counter(what, TRACK_UNUSED, 0);
    vertices = 0;
    foreach (tracks[k]) vertices += no_vertex(tracks[k]);
    expect_counter(what, NO_VERTEX, vertices);
    check(stat("track frame missing") == missing + 1, {what, ": no pass missed its frame"});
  endtask

  // T + 1's frame ends one cycle past the late edge of the first calo frame of T + 1; a second
  // calo frame of T + 1 reads it when second is set, and later frames write over both slots
  task second_pass(bit second);
    string what = $sformatf(
        "review_flags: frame one past the late edge, %s",
        second ? "second pass of its tick" : "no second pass"
    );
    bit [15:0] tick = 16'(env.rng.next64());
    int late_reads = used_at(-16);
    wv_pf_frame calo[$];
    wv_pf_frame tracks[$];
    longint s;
    longint p;
    fresh();
    s = env.base(80);
    p = env.pass_start(s);
    calo.push_back(quiet_calo(tick));
    calo.push_back(quiet_calo(tick + 1));
    if (second) calo.push_back(quiet_calo(tick + 1));
    for (int k = 0; k < 2; k++) tracks.push_back(track_frame(tick + 16'(k)));
    send_calo(s, calo);
    void'(place(tracks[0], p - 2));
    void'(place(tracks[1], p + 15));
    void'(place(track_frame(tick + 16'h4000), p + 75));
    void'(place(track_frame(tick + 16'h4001), p + 91));
    env.settle();

    expect_pass({what, ", first pass"}, calo[0], s + 15, tracks[0]);
    expect_pass({what, ", second pass"}, calo[1], s + 31, null);
    if (second) expect_pass({what, ", third pass"}, calo[2], s + 47, tracks[1]);
    expect_counter(what, TRACK_MISSING, 1);
    expect_counter(what, TRACK_UNUSED, second ? 0 : 1);
    if (second) check(used_at(-16) == late_reads + 1, {what, ": frame not read by the third pass"});
  endtask

  virtual task body();
    int ends[4] = '{19, 18, 2, 1};
    fork
      watch_tx();
    join_none
    repeat (2) begin
      shared_cycle(0);
      shared_cycle(1);
      good_after_broken();
    end
    foreach (ends[i]) error_range(ends[i]);
    dropped(1);
    dropped(env.rng.range(2, 14));
    dropped(15);
    for (int b = 0; b < 4; b++) calo_tick_flipped(b);
    calo_error_fakes();
    repeated_tick();
    second_pass(1);
    second_pass(0);
    env.settle();
    env.check_counters();
  endtask

endclass

initial begin
  static wv_pf_test_review_flags test = new();
  tests.push_back(test);
end
