// lane 3, every lane at zero skew: one frame with a bit error in the word index of word 2 and one
// that turns the word index of word 8 into 0
class wv_test_review_index extends wv_align_test;
  function new();
    super.new("review_index");
  endfunction

  virtual task body();
    int skews[LANES] = '{0, 0, 0, 0, 0, 0, 0, 0};
    wv_stim stims[$];
    wv_lane_fault fault;
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 14; i++) stims.push_back(stim_with(-1, null));
    fault = wv_lane_fault::bit_error(2, 60);
    fault.add_bit_error(8, 63);
    stims[6].fault[3] = fault;
    play(stims);
    settle();
    expect_model(env.align.slips[3] == 0 && env.align.in_sync(3), "lane 3 stays in sync");
    expect_model(stims[6].slot.crc_event == 8'h08 && stims[6].slot.lane_fail == 8'h08,
                 "lane 3 fails that tick with a CRC error");
    end_run();
  endtask
endclass

initial begin
  static wv_test_review_index test = new();
  tests.push_back(test);
end
