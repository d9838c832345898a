// every chained test extends this class and fills in body()
virtual class wv_chain_test;
  string name;
  wv_chain_env env;
  longint max_cycles = 0;
  wv_forest forest;
  wv_shower_maker maker;

  function new(string name);
    this.name = name;
  endfunction

  pure virtual task body();

  // the generated forest, checked against the trainer's own results, and a set of shower responses
  function bit load_case();
    string path;
    string frames_path;
    forest = new();
    if (!$value$plusargs("forest=%s", path)) path = "dv/tests/cases/wv_bdt_forest.hex";
    if (!$value$plusargs("forest_frames=%s", frames_path))
      frames_path = "dv/tests/cases/wv_bdt_forest_frames.hex";
    if (!forest.load(path)) return 0;
    check(forest.trees == env.trees && forest.depth == env.depth, $sformatf(
          "forest of %0d trees of depth %0d for a classifier of %0d trees of depth %0d",
          forest.trees,
          forest.depth,
          env.trees,
          env.depth
          ));
    forest.cross_check(frames_path);
    maker = new(env.trigger.rng.next64());
    maker.draw_coefficients();
    return 1;
  endfunction

  // coefficients of the shower responses and the thresholds the forest was trained with
  task configure_trigger();
    env.trigger.configure(maker.set);
    env.write_trigger_thresholds(forest);
  endtask

  // quiet ticks through start-up
  task start_trigger(bit [15:0] first_tick);
    env.trigger.fill = env.trigger.FILL_TEMPLATE;
    env.trigger.template = maker.quiet();
    env.trigger.start_traffic(first_tick);
    env.trigger.wait_cycles(16 * 6);
  endtask
endclass
