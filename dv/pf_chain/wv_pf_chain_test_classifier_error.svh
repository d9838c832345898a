class wv_pf_chain_test_classifier_error extends wv_pf_chain_bdt_test;

  localparam int COLLISIONS = 200;
  localparam int FLIP_PERCENT = 12;

  // two frames in a row with a bit error, away from the start and the end
  localparam int PAIR_FIRST = 60;

  localparam int FLIP_PAYLOAD = 0;
  localparam int FLIP_TICK = 1;
  localparam int FLIP_LANE_ID = 2;
  localparam int FLIP_KINDS = 3;

  function new();
    super.new("classifier_error");
    max_cycles = 40000;
  endfunction

  function void plan_flip(wv_random picker, wv_pf_tick record, int kind);
    case (kind)
      FLIP_PAYLOAD: link.flip(record, picker.below(JETS), 0, picker.below(60));
      FLIP_TICK: link.flip(record, picker.below(4), 1, picker.below(4));
      default: link.flip(record, 4, 1, picker.below(4));
    endcase
  endfunction

  // the correlator's frames of the ticks with a bit error, and only those, carry a calo input error
  function void check_frames(output int error_frames);
    error_frames = 0;
    foreach (env.received[i]) begin
      wv_pf_tick record = env.received[i];
      wv_pf_flip planned = link.find(record);
      bit flipped = planned != null && planned.applied;
      bit [11:0] in_flags = record.calo.flags();
      bit [11:0] out_flags = record.out.flags();
      string label = $sformatf(
          "frame of %s%s", record.describe(), flipped ? {" with ", planned.describe()} : ""
      );
      check(in_flags[UPSTREAM_ERROR_FLAG] == flipped && in_flags[UNCONFIGURED_FLAG] == 0, $sformatf(
            "%s: classifier flags %03h", label, in_flags));
      check(out_flags[FLAG_CALO_ERROR] == flipped, $sformatf(
            "%s: output flags %03h, calo input error expected %0d", label, out_flags, flipped));
      if (!flipped) continue;
      error_frames++;
      check(out_flags[FLAG_NO_VERTEX:FLAG_TRACK_MISSING] == 0, $sformatf(
            "%s: output flags %03h, expected none of bits 2 to 4", label, out_flags));
      for (int w = 0; w < WORDS; w++) begin
        check(record.out.data[w][59:0] == 0, $sformatf(
              "%s: word %0d %016h, expected no candidate", label, w, record.out.data[w]));
      end
    end
  endfunction

  // both blocks in series, from word 15 on the link into the classifier
  function void check_latency();
    int series = BDT_DELAY + env.latency;
    check(link.ends.size() == env.received.size(), $sformatf(
          "%0d frames on the link into the classifier, %0d correlator frames",
          link.ends.size(),
          env.received.size()
          ));
    foreach (env.received[i]) begin
      wv_pf_tick record = env.received[i];
      if (i >= link.ends.size()) break;
      check(record.calo_c - link.ends[i] == BDT_DELAY && record.out_first - link.ends[i] == series,
            $sformatf(
            "frame of %s: link word 15 in %0d, calo word 15 in %0d, output word 0 in %0d, expected %0d cycles in series",
            record.describe(),
            link.ends[i],
            record.calo_c,
            record.out_first,
            series
            ));
    end
  endfunction

  // track frames that no pass reads and that a later frame writes over: those of the ticks with a
  // bit error, and those sent for ticks before the trigger processor's first frame
  function int unused_expected(output int before_first);
    int count = 0;
    before_first = 0;
    for (int k = 0; k < env.ticks.size() - 2; k++) begin
      wv_pf_tick record = env.ticks[k];
      wv_pf_flip planned = link.find(record);
      if (planned != null && planned.applied) count++;
      else if (record.calo_c < 0) before_first++;
    end
    return count + before_first;
  endfunction

  task check_counter(bit correlator, int counter, string counter_name, int expected);
    bit [31:0] value;
    if (correlator) read_correlator_counter(counter, value);
    else read_classifier_counter(counter, value);
    check(value == expected, $sformatf(
          "%s %s reads %0d, expected %0d",
          correlator ? "correlator" : "classifier",
          counter_name,
          value,
          expected
          ));
  endtask

  virtual task body();
    wv_pf_tick sent[$];
    wv_random picker;
    int kinds[FLIP_KINDS];
    int planned = 0;
    int error_frames;
    int before_first;
    int unused;

    draw(COLLISIONS);
    if (!load_forest_case()) return;
    env.settings.puppi_en = 1;
    configure_chain();
    start_trigger(16'h7FF0);

    // bit errors on collisions only, each kind in turn, never in the last two, whose track frames
    // no later frame writes over
    picker = new(env.trigger.rng.next64());
    foreach (kinds[k]) kinds[k] = 0;
    foreach (collisions[i]) begin
      wv_pf_tick record = env.queue(collisions[i], 1, null);
      bit chosen = i == PAIR_FIRST || i == PAIR_FIRST + 1 || picker.chance(FLIP_PERCENT);
      sent.push_back(record);
      if (chosen && i < COLLISIONS - 2) begin
        plan_flip(picker, record, planned % FLIP_KINDS);
        kinds[planned%FLIP_KINDS]++;
        planned++;
      end
    end
    finish_chain();

    check(link.applied == planned && link.waiting.size() == 0, $sformatf(
          "%0d bit errors planned, %0d made on the link", planned, link.applied));
    foreach (collisions[i]) begin
      wv_pf_expectation expectation;
      check_tick(sent[i], expectation);
    end
    check_frames(error_frames);
    check(error_frames == planned, $sformatf(
          "%0d correlator frames of ticks with a bit error, %0d planned", error_frames, planned));
    check_latency();
    unused = unused_expected(before_first);

    // a frame with a bit error is a CRC error at the classifier and a good frame with flag bit 5
    // at the correlator, and its track frame is written over unused two ticks later
    check_counter(0, wv_bdt_dv_pkg::CRC_ERR, "CRC_ERR", planned);
    check_counter(0, wv_bdt_dv_pkg::FRAMING_ERR, "FRAMING_ERR", 0);
    check_counter(1, wv_pf_dv_pkg::CALO_UPSTREAM_ERR, "CALO_UPSTREAM_ERR", planned);
    check_counter(1, wv_pf_dv_pkg::CALO_CRC_ERR, "CALO_CRC_ERR", 0);
    check_counter(1, wv_pf_dv_pkg::CALO_FRAMING_ERR, "CALO_FRAMING_ERR", 0);
    check_counter(1, wv_pf_dv_pkg::TRACK_UNUSED, "TRACK_UNUSED", unused);

    $display("figure collisions %0d, bit errors %0d (payload %0d, tick %0d, lane ID %0d)",
             COLLISIONS, planned, kinds[FLIP_PAYLOAD], kinds[FLIP_TICK], kinds[FLIP_LANE_ID]);
    $display(
        "figure correlator frames %0d, with a calo input error %0d, classifier frames checked %0d",
        env.received.size(), error_frames, classifier.tx_checker.frames_checked);
    $display("figure track frames unused %0d, of them %0d before the first calo frame", unused,
             before_first);
    $display("figure classifier results %0d, with the pass bit set %0d", classifier.reference.stat(
             "results"), classifier.reference.stat("passes"));
    check(classifier.reference.stat("passes") > 0,
          "no classifier result with the pass bit set, so the result fields stayed zero");
    check(kinds[FLIP_PAYLOAD] > 0 && kinds[FLIP_TICK] > 0 && kinds[FLIP_LANE_ID] > 0, $sformatf(
          "bit errors of each kind expected, %0d payload, %0d tick and %0d lane ID",
          kinds[FLIP_PAYLOAD],
          kinds[FLIP_TICK],
          kinds[FLIP_LANE_ID]
          ));
  endtask

endclass

initial begin
  static wv_pf_chain_test_classifier_error test = new();
  tests.push_back(test);
end
