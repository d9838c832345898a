class wv_pf_chain_test_puppi_off extends wv_pf_chain_test;

  localparam int COLLISIONS = 150;
  localparam int NO_VERTEX_PERCENT = 5;

  function new();
    super.new("puppi_off");
    max_cycles = 40000;
  endfunction

  virtual task body();
    wv_pf_tick sent[$];
    int no_vertex = 0;
    int neutrals = 0;

    // noise in the ignored bits and in the fields of invalid tracks, and track frames at the early
    // edge of the window, where each is written behind the pass that reads the frame before it
    draw(COLLISIONS, NO_VERTEX_PERCENT, 1);
    env.settings.puppi_en = 0;
    env.offset = WINDOW_EARLY;
    configure();
    start_trigger(16'hFFC0);
    foreach (collisions[i]) sent.push_back(env.queue(collisions[i], 0, null));
    env.finish();

    foreach (collisions[i]) begin
      wv_pf_expectation expectation;
      check_tick(sent[i], expectation);
      if (expectation == null) continue;
      count_charged(sent[i]);
      if (!collisions[i].vertex_valid) no_vertex++;
      for (int w = NEUTRAL_FIRST_WORD; w < WORDS; w++) begin
        if (sent[i].out.data[w][29:0] != 0) neutrals++;
        if (sent[i].out.data[w][59:30] != 0) neutrals++;
      end
    end
    env.settings.report();
    report_charged(COLLISIONS);
    $display("figure neutral candidates %0d, collisions without a vertex %0d", neutrals, no_vertex);
    check(no_vertex > 0 && neutrals >= COLLISIONS, $sformatf(
          "%0d collisions without a vertex and %0d neutral candidates, expected some of the first and %0d of the second",
          no_vertex,
          neutrals,
          COLLISIONS
          ));
  endtask

endclass

initial begin
  static wv_pf_chain_test_puppi_off test = new();
  tests.push_back(test);
end
