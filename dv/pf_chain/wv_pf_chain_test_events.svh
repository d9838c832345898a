class wv_pf_chain_test_events extends wv_pf_chain_test;

  localparam int COLLISIONS = 300;
  localparam int GAP_TICKS = 4;

  // with DZ_MAX at three times the z0 resolution and pile-up spread over 120 LSB of z, about 8 %
  // of pile-up pT falls inside the cut and under 0.3 % of hard-scatter pT outside it; the bounds
  // leave room for the draw. A PUPPI that does not separate gives both neutral classes about the
  // same mean weight.
  localparam real PILE_UP_REMOVED_MIN = 0.85;
  localparam real HARD_KEPT_MIN = 0.98;
  localparam real SEPARATION_MIN = 0.3;
  localparam int NEUTRALS_MIN = 50;

  function new();
    super.new("events");
    max_cycles = 60000;
  endfunction

  virtual task body();
    wv_pf_tick first[$];
    wv_pf_tick second[$];
    wv_pf_dv_pkg::wv_pf_apb_result_t result;
    longint last_c;
    real separation;

    draw(COLLISIONS);
    env.settings.puppi_en = 1;
    configure();
    start_trigger(16'h2000);

    // every collision twice, first with PUPPI and then without, quiet ticks between
    foreach (collisions[i]) first.push_back(env.queue(collisions[i], 1, null));
    queue_quiet(GAP_TICKS);
    foreach (collisions[i]) second.push_back(env.queue(collisions[i], 0, null));

    // PUPPI_EN cleared a tick after the last pass of the first send
    wait_sent(first[COLLISIONS-1]);
    last_c = first[COLLISIONS-1].stim.slot.t_cycle + TRIGGER_TO_WORD15;
    env.trigger.wait_until(last_c + env.track_wait + WORDS);
    env.settings.puppi_en = 0;
    env.transfer(1, PF_CTRL, 32'h0, result);
    check(
        result.done > last_c + env.track_wait &&
              result.done <= last_c + env.track_wait + WORDS * (GAP_TICKS + 1),
        $sformatf(
        "CTRL write completed in cycle %0d, outside the quiet ticks after cycle %0d",
        result.done,
        last_c
        ));
    env.finish();

    foreach (collisions[i]) begin
      wv_pf_expectation expectation;
      wv_pf_expectation unused;
      check_tick(first[i], expectation);
      check_tick(second[i], unused);
      if (expectation == null || unused == null) continue;
      for (int w = 0; w < CHARGED_WORDS; w++) begin
        check(first[i].out.data[w] == second[i].out.data[w], $sformatf(
              "collision %0d word %0d: %016h with PUPPI, %016h without",
              i,
              w,
              first[i].out.data[w],
              second[i].out.data[w]
              ));
      end
      count_charged(first[i]);
      count_neutral(first[i], second[i], expectation);
    end
    env.settings.report();
    report_charged(COLLISIONS);
    report_neutral();

    check(ratio(pile_up_removed, pile_up_sent) >= PILE_UP_REMOVED_MIN, $sformatf(
          "pile-up charged pT removed %.3f, expected at least %.2f",
          ratio(
              pile_up_removed, pile_up_sent
          ),
          PILE_UP_REMOVED_MIN
          ));
    check(ratio(hard_kept, hard_sent) >= HARD_KEPT_MIN, $sformatf(
          "hard-scatter charged pT kept %.3f, expected at least %.2f",
          ratio(
              hard_kept, hard_sent
          ),
          HARD_KEPT_MIN
          ));
    check(neutral_count[PILE_UP] >= NEUTRALS_MIN && neutral_count[HARD] >= NEUTRALS_MIN, $sformatf(
          "%0d pile-up and %0d hard-scatter neutral candidates, expected %0d of each",
          neutral_count[PILE_UP],
          neutral_count[HARD],
          NEUTRALS_MIN
          ));
    separation = ratio(neutral_weighted[HARD], neutral_unweighted[HARD]) -
        ratio(neutral_weighted[PILE_UP], neutral_unweighted[PILE_UP]);
    check(separation >= SEPARATION_MIN, $sformatf(
          "mean PUPPI weight of hard-scatter neutrals above pile-up by %.3f, expected at least %.2f",
          separation,
          SEPARATION_MIN
          ));
  endtask

endclass

initial begin
  static wv_pf_chain_test_events test = new();
  tests.push_back(test);
end
