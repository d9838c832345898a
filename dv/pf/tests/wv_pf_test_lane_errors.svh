class wv_pf_test_lane_errors extends wv_pf_test;

  localparam int REPEATS = 4;

  function new();
    super.new("lane_errors");
    max_cycles = 300000;
  endfunction

  task good_ticks(int count);
    repeat (count) begin
      env.keep_up();
      void'(env.send_tick(env.stim.next_pair()));
    end
  endtask

  // one frame with the fault on the lane, then a frame right behind it on that lane
  task faulty_tick(int lane, wv_pf_fault_kind_e kind);
    wv_pf_pair  pair = env.stim.next_pair();
    wv_pf_fault fault = env.stim.make_fault(kind, lane);
    env.keep_up();
    if (lane == CALO) void'(env.send_tick(pair, 0, -9, fault, null));
    else void'(env.send_tick(pair, 0, -9, null, fault));
    if (kind == FAULT_EARLY_NEXT && lane == TRACK) begin
      pair = env.stim.next_pair();
      void'(env.send_tick(pair, 0, -9, null, null, 0));
      void'(env.track().push_frame(pair.track));
    end
  endtask

  // a tick whose track frame is changed before it is sent
  task track_event(string what);
    wv_pf_pair pair = env.stim.next_pair();
    wv_pf_frame calo = pair.calo.copy();
    bit [11:0] flags = pair.calo.flags();
    env.keep_up();
    case (what)
      "missing": begin
        void'(env.send_tick(pair, 0, -9, null, null, 0));
        return;
      end
      "wrong tick": begin
        pair.track.set_tick(pair.tick ^ 16'(1 << env.rng.below(16)));
        pair.track.seal();
      end
      "no vertex": begin
        pair.track.data[0][53] = 1'b0;
        pair.track.seal();
      end
      "flag 5", "flag 0", "flags 0 and 5", "flag 5 then good": begin
        flags[5] = what != "flag 0";
        flags[0] = what == "flag 0" || what == "flags 0 and 5";
        pair.calo.set_flags(flags);
        pair.calo.seal();
      end
      default: ;
    endcase
    void'(env.send_tick(pair));
    if (what == "repeated") begin
      void'(env.track().push_frame(pair.track));
      void'(env.track().push_frame(pair.track));
    end

    // the calo frame again, so its tick finds the track frame left unread, or already read
    if (what == "flag 5 then good" || what == "calo repeated") begin
      pair.calo = calo;
      void'(env.send_tick(pair, 0, -9, null, null, 0));
    end
  endtask

  virtual task body();
    string events[$] = {"missing",
                        "wrong tick",
                        "no vertex",
                        "repeated",
                        "flag 5",
                        "flag 0",
                        "flags 0 and 5",
                        "flag 5 then good",
                        "calo repeated"};
    env.stim.upstream_percent = 0;
    good_ticks(4);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int kind = 1; kind < FAULT_KINDS; kind++) begin
        repeat (REPEATS) begin
          faulty_tick(lane, wv_pf_fault_kind_e'(kind));
          good_ticks(env.rng.range(0, 2));
        end
      end
    end
    // back-dated starts on every word of either lane
    for (int lane = 0; lane < LANES; lane++) begin
      for (int first = 1; first < WORDS; first++) begin
        wv_pf_fault fault = env.stim.make_fault(FAULT_BACK_DATED, lane);
        fault.first = first;
        env.keep_up();
        if (lane == CALO) void'(env.send_tick(env.stim.next_pair(), 0, -9, fault, null));
        else void'(env.send_tick(env.stim.next_pair(), 0, -9, null, fault));
        good_ticks(env.rng.range(0, 1));
      end
    end
    foreach (events[i]) begin
      repeat (REPEATS) begin
        track_event(events[i]);
        good_ticks(env.rng.range(0, 2));
      end
    end

    // every fault kind at random on both lanes with gaps and junk between frames
    env.start_traffic(0, 4, -14, -4);
    env.traffic.calo_fault_percent = 15;
    env.traffic.track_fault_percent = 15;
    env.traffic.missing_percent = 5;
    env.traffic.repeat_percent = 5;
    env.traffic.wrong_tick_percent = 5;
    env.traffic.junk_percent = 10;
    env.wait_cycles(WORDS * 600);
    env.drain();
    env.check_counters();

    check(env.model.stat("calo CRC error") >= REPEATS && env.model.stat("track CRC error"
          ) >= REPEATS, "lane_errors: too few CRC errors");
    check(env.model.stat("calo framing error") >= REPEATS && env.model.stat("track framing error"
          ) >= REPEATS, "lane_errors: too few framing errors");
    check(env.model.stat("calo lane-ID error") >= REPEATS && env.model.stat("track lane-ID error"
          ) >= REPEATS, "lane_errors: too few lane-ID errors");
    check(env.model.stat("calo lost") > 0 && env.model.stat("track lost") > 0,
          "lane_errors: no lost frame on a lane");
    check(env.model.stat("calo strays") > 0 && env.model.stat("track strays") > 0,
          "lane_errors: no stray on a lane");
    check(env.model.stat("calo back-dated") > 0 && env.model.stat("track back-dated") > 0,
          "lane_errors: no back-dated start on a lane");
    check(env.model.stat("upstream error") >= 2 * REPEATS, "lane_errors: too few upstream errors");
    check(env.model.stat("used at offset -25") >= REPEATS,
          "lane_errors: no track frame read after a calo input error");
    check(env.model.stat("track input error flagged") > 0 && env.model.stat("no vertex"
          ) >= REPEATS && env.model.stat("track frame missing") >= REPEATS,
          "lane_errors: a pass flag never occurred");
  endtask

endclass

initial begin
  static wv_pf_test_lane_errors test = new();
  tests.push_back(test);
end
