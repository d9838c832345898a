// every chained correlator test extends this class and fills in body()
virtual class wv_pf_chain_test;
  string name;
  wv_pf_chain_env env;
  longint max_cycles = 0;
  wv_pf_generator generator;
  wv_pf_collision collisions[$];

  // pile-up and hard-scatter charged pT, and neutral pT with and without PUPPI, by class
  longint unsigned pile_up_sent;
  longint unsigned pile_up_removed;
  longint unsigned hard_sent;
  longint unsigned hard_kept;
  longint unsigned neutral_weighted[2];
  longint unsigned neutral_unweighted[2];
  int neutral_count[2];
  int neutral_unknown;
  int ticks_checked;

  localparam int PILE_UP = 0;
  localparam int HARD = 1;

  function new(string name);
    this.name = name;
  endfunction

  pure virtual task body();

  function void draw(int count, int no_vertex_percent = 0, bit junk = 0);
    generator = new(env.trigger.rng.next64());
    generator.no_vertex_percent = no_vertex_percent;
    generator.junk = junk;
    for (int i = 0; i < count; i++) collisions.push_back(generator.draw(i));
  endfunction

  // trigger processor thresholds for particle flow: jets and clusters well below the hard scatter
  task configure_trigger();
    wv_thresholds thr = new();
    thr.jet = 64;
    thr.eg  = 32;
    env.trigger.configure(generator.maker.set);
    env.trigger.write_thresholds(thr);
  endtask

  task configure();
    fork
      configure_trigger();
      env.configure_correlator();
    join
  endtask

  // quiet ticks through the trigger processor's start-up
  task start_trigger(bit [15:0] first_tick);
    env.trigger.fill = env.trigger.FILL_TEMPLATE;
    env.trigger.template = generator.maker.quiet();
    env.trigger.start_traffic(first_tick);
    env.trigger.wait_cycles(16 * 6);
  endtask

  function void queue_quiet(int count);
    repeat (count) begin
      void'(env.queue(null, env.settings.puppi_en, env.trigger.template));
    end
  endfunction

  task wait_sent(wv_pf_tick record);
    env.trigger.wait_sent(record.stim);
  endtask

  // every field of the frame of a collision's tick against the bench's own expectation
  function void check_tick(wv_pf_tick record, output wv_pf_expectation expect_out);
    wv_pf_collision collision = record.collision;
    wv_pf_expectation expectation = new();
    bit [11:0] flags;
    string label = $sformatf("frame of %s", record.describe());
    expect_out = null;
    if (record.calo_c < 0 || record.out == null || record.track_e < 0) begin
      check(0, $sformatf("%s: not sent or not received", label));
      return;
    end
    check(record.calo_good, $sformatf("%s: calo frame not good at the correlator", label));
    expectation.compute(record.calo, record.calo_good, collision.tracks, collision.vertex_valid,
                        collision.vertex_z, env.settings);
    flags = '0;
    flags[FLAG_LANE_ERROR] = record.calo.flags() & 1;
    flags[FLAG_CALO_ERROR] = expectation.calo_error;
    flags[FLAG_NO_VERTEX] = !collision.vertex_valid && !expectation.calo_error;
    check(record.out.flags() == flags, $sformatf(
          "%s: flags %03h, expected %03h", label, record.out.flags(), flags));
    for (int j = 0; j < TRACKS; j++) begin
      bit [29:0] actual = record.out.data[j/2][30*(j%2)+:30];
      check(actual == expectation.charged[j], $sformatf(
            "%s track %0d: candidate %08h, expected %08h (used %0d, PV %0d, link %0d)",
            label,
            j,
            actual,
            expectation.charged[j],
            expectation.used[j],
            expectation.pv[j],
            expectation.link[j]
            ));
    end
    for (int i = 0; i < OBJECTS; i++) begin
      int word = i < JETS ? NEUTRAL_FIRST_WORD + i / 2 : PHOTON_FIRST_WORD + (i - JETS) / 2;
      bit [29:0] actual = record.out.data[word][30*(i%2)+:30];
      bit [2:0] kind;
      bit may_be_empty;
      int low;
      int high;
      expectation.neutral(i, env.settings, record.puppi_en, kind, may_be_empty, low, high);
      if (actual == '0) begin
        check(may_be_empty, $sformatf(
              "%s object %0d: no neutral candidate, expected pT %0d to %0d (residual %.0f, alpha %.1f)",
              label,
              i,
              low,
              high,
              expectation.residual[i],
              expectation.alpha[i]
              ));
      end else begin
        int shown = actual[13:0];
        int shown_low = low > CANDIDATE_PT_MAX ? CANDIDATE_PT_MAX : low;
        int shown_high = high > CANDIDATE_PT_MAX ? CANDIDATE_PT_MAX : high;
        check(
            low <= high && actual[28:26] == kind && shown >= shown_low && shown <= shown_high &&
                  actual[19:14] == 6'(expectation.objects[i].eta) &&
                  actual[25:20] == 6'(expectation.objects[i].phi) && actual[29] == 1'b0,
            $sformatf(
            "%s object %0d: candidate %08h, expected type %0d, pT %0d to %0d%s (residual %.0f, alpha %.1f)",
            label,
            i,
            actual,
            kind,
            low,
            high,
            may_be_empty ? " or none" : "",
            expectation.residual[i],
            expectation.alpha[i]
            ));
      end
    end
    ticks_checked++;
    expect_out = expectation;
  endfunction

  // charged pT sent and kept or removed, by the truth of each track
  function void count_charged(wv_pf_tick record);
    foreach (record.collision.tracks[j]) begin
      wv_track_t track = record.collision.tracks[j];
      bit [2:0] kind = record.out.data[j/2][30*(j%2)+26+:3];
      if (!track.valid) continue;
      if (track.pile_up) begin
        pile_up_sent += track.pt;
        if (kind == TYPE_PILE_UP) pile_up_removed += track.pt;
      end else begin
        hard_sent += track.pt;
        if (kind == TYPE_CHARGED_HADRON || kind == TYPE_ELECTRON) hard_kept += track.pt;
      end
    end
  endfunction

  // neutral pT of the same collision with PUPPI and without, by the truth of the object's window
  function void count_neutral(wv_pf_tick weighted, wv_pf_tick unweighted,
                              wv_pf_expectation expectation);
    for (int i = 0; i < OBJECTS; i++) begin
      int word = i < JETS ? NEUTRAL_FIRST_WORD + i / 2 : PHOTON_FIRST_WORD + (i - JETS) / 2;
      bit [29:0] with_puppi = weighted.out.data[word][30*(i%2)+:30];
      bit [29:0] without = unweighted.out.data[word][30*(i%2)+:30];
      real hard;
      real pile_up;
      int cls;
      check(with_puppi[13:0] <= without[13:0], $sformatf(
            "collision %0d object %0d: neutral pT %0d with PUPPI, %0d without",
            weighted.collision.id,
            i,
            with_puppi[13:0],
            without[13:0]
            ));
      if (without == '0) continue;
      weighted.collision.neutral_in(expectation.objects[i].row, expectation.objects[i].col,
                                    i < JETS ? 2 : 1, hard, pile_up);
      if (hard == 0.0 && pile_up == 0.0) begin
        neutral_unknown++;
        continue;
      end
      cls = pile_up > hard ? PILE_UP : HARD;
      neutral_count[cls]++;
      neutral_weighted[cls] += with_puppi[13:0];
      neutral_unweighted[cls] += without[13:0];
    end
  endfunction

  static function real ratio(longint unsigned part, longint unsigned whole);
    return whole == 0 ? 0.0 : real'(part) / real'(whole);
  endfunction

  function void report_charged(int collisions_count);
    $display("figure collisions %0d, trigger processor and correlator frames checked %0d",
             collisions_count, ticks_checked);
    $display("figure pile-up charged pT removed %.3f (%0d of %0d)", ratio(
             pile_up_removed, pile_up_sent), pile_up_removed, pile_up_sent);
    $display("figure hard-scatter charged pT kept %.3f (%0d of %0d)", ratio(hard_kept, hard_sent),
             hard_kept, hard_sent);
  endfunction

  function void report_neutral();
    $display("figure mean PUPPI weight of pile-up neutrals %.3f (%0d of %0d, %0d candidates)",
             ratio(neutral_weighted[PILE_UP], neutral_unweighted[PILE_UP]),
             neutral_weighted[PILE_UP], neutral_unweighted[PILE_UP], neutral_count[PILE_UP]);
    $display("figure mean PUPPI weight of hard-scatter neutrals %.3f (%0d of %0d, %0d candidates)",
             ratio(neutral_weighted[HARD], neutral_unweighted[HARD]), neutral_weighted[HARD],
             neutral_unweighted[HARD], neutral_count[HARD]);
    $display("figure neutral candidates without neutral deposits %0d", neutral_unknown);
  endfunction
endclass
