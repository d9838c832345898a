// lane 0 eight cycles ahead of the latest lane: a one-bit error in data[63:60] of word 12 costs that
// tick alone, for each of the four bits
class wv_test_review_flip extends wv_align_test;
  function new();
    super.new("review_flip");
  endfunction

  virtual task body();
    int skews[LANES] = '{0, 8, 8, 8, 8, 8, 8, 8};
    wv_stim stims[$];
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 24; i++) stims.push_back(stim_with(-1, null));
    for (int b = 0; b < 4; b++) stims[6+4*b].fault[0] = wv_lane_fault::bit_error(12, 60 + b);
    play(stims);
    settle();
    expect_model(slips() == 0 && lane_at(0, 9), "lane 0 stays in sync at read delay 9");
    for (int b = 0; b < 4; b++) begin
      wv_slot slot = stims[6+4*b].slot;
      expect_model(slot.lane_fail == 8'h01 && slot.crc_event == 8'h01, $sformatf(
                   "bit %0d: only lane 0 fails, with a CRC error", 60 + b));
    end
    end_run();
  endtask
endclass

initial begin
  static wv_test_review_flip test = new();
  tests.push_back(test);
end
