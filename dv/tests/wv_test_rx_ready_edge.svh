// an early lane searches after a dead tick while its next frame breaks at word 0 to 15, so the
// break falls on either side of t - 2, the last cycle that decides whether the lane is ready; one run
// per offset of the lane, from 0 to 8 cycles early
class wv_test_rx_ready_edge extends wv_align_test;
  localparam int LANE = 3;
  localparam int SPACING = 8;

  function new();
    super.new("rx_ready_edge");
  endfunction

  // a word index that is neither the right one nor 0, with the CRC sealed over it
  function wv_lane_fault break_at(int word);
    wv_lane_fault fault = new();
    fault.index_word  = word;
    fault.index_value = (word + 5) % WORDS == 0 ? 1 : (word + 5) % WORDS;
    return fault;
  endfunction

  task early_by(int early);
    int skews[LANES] = '{8, 8, 8, 8, 8, 8, 8, 8};
    wv_stim stims[$];
    skews[LANE] = 8 - early;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 6 + SPACING * WORDS + 8; i++) stims.push_back(stim_with(-1, null));
    for (int word = 0; word < WORDS; word++) begin
      int base = 6 + SPACING * word;
      stims[base].fault[LANE]   = dead_fault();
      stims[base+2].fault[LANE] = break_at(word);
    end
    play(stims);
    settle();
    expect_model(env.align.joins[LANE] > WORDS && env.align.in_sync(LANE), $sformatf(
                 "lane %0d, %0d cycles early, joins after every dead tick", LANE, early));
    expect_model(env.align.stretches == 0 && env.align.skips == 0 && refusals() == 0,
                 "the read point stays");
    end_run();
  endtask

  virtual task body();
    for (int early = 0; early <= 8; early++) early_by(early);
  endtask
endclass

initial begin
  static wv_test_rx_ready_edge test = new();
  tests.push_back(test);
end
