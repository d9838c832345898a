// every chained test with the classifier between the trigger processor and the correlator extends
// this class
virtual class wv_pf_chain_bdt_test extends wv_pf_chain_test;
  wv_pf_classifier_side classifier;
  wv_pf_link_fault link;
  wv_chain_pkg::wv_forest forest;

  function new(string name);
    super.new(name);
  endfunction

  // the generated forest, checked against the trainer's own results
  function bit load_forest_case();
    string path;
    string frames_path;
    forest = new();
    if (!$value$plusargs("forest=%s", path)) path = "dv/tests/cases/wv_bdt_forest.hex";
    if (!$value$plusargs("forest_frames=%s", frames_path))
      frames_path = "dv/tests/cases/wv_bdt_forest_frames.hex";
    if (!forest.load(path)) return 0;
    check(forest.trees == classifier.trees && forest.depth == classifier.depth, $sformatf(
          "forest of %0d trees of depth %0d for a classifier of %0d trees of depth %0d",
          forest.trees,
          forest.depth,
          classifier.trees,
          classifier.depth
          ));
    forest.cross_check(frames_path);
    return 1;
  endfunction

  // the correlator's calo lane expects the lane ID that the classifier sends
  task configure_chain();
    bit [31:0] lane_id;
    bit [31:0] value;
    classifier.read(wv_bdt_dv_pkg::REG_TX_LANE_ID, lane_id);
    env.calo_lane_id = lane_id[3:0];
    fork
      configure_trigger();
      begin
        env.configure_correlator();
        env.write(wv_pf_dv_pkg::REG_CALO_LANE_ID, lane_id);
        env.read(wv_pf_dv_pkg::REG_CALO_LANE_ID, value);
      end
      classifier.load_forest(forest);
    join
  endtask

  // every classifier word predicted has been checked once the correlator's frames are in
  task finish_chain();
    longint limit = env.now() + DRAIN_LIMIT;
    env.finish();
    while (env.now() < limit && classifier.busy(env.now())) env.wait_cycles(1);
    wv_bdt_dv_pkg::check(classifier.unchecked() == 0, $sformatf(
                         "%0d words predicted by the classifier's reference model were never checked",
                         classifier.unchecked()
                         ));
  endtask

  task read_correlator_counter(int counter, output bit [31:0] value);
    env.read(wv_pf_dv_pkg::REG_COUNTER_BASE + 16'(4 * counter), value);
  endtask

  task read_classifier_counter(int counter, output bit [31:0] value);
    classifier.read(wv_bdt_dv_pkg::counter_address(counter), value);
  endtask
endclass
