// every lane but one dies for three ticks, and in the second of them the lane left, the only one
// in sync, shows another tick number: with its CRC correct, or through a bit error in the sideband
// of words 0 to 3 that its CRC then fails. The lane left is the read-point lane in half the rounds.
class wv_test_rx_lone_tick extends wv_align_test;
  localparam int ROUNDS = 12;

  function new();
    super.new("rx_lone_tick");
  endfunction

  task round(int number);
    int skews[LANES];
    wv_stim stims[$];
    wv_lane_fault fault = new();
    int lone = env.rng.below(LANES);
    bit reads_first = number % 2 == 0;
    bit sealed = number % 4 < 2;
    foreach (skews[k]) skews[k] = env.rng.range(2, 6);
    skews[lone] = reads_first ? 8 : 0;
    if (sealed) fault.tick_offset = env.rng.chance(50) ? env.rng.range(1, 3) : -env.rng.range(1, 3);
    else begin
      fault.flip_word = env.rng.below(4);
      fault.flip_bit  = 64 + env.rng.below(4);
    end
    note($sformatf(
         "rx_lone_tick: round %0d, lane %0d left%s, tick offset %0d, sideband bit %0d of word %0d",
         number,
         lone,
         reads_first ? " as the read-point lane" : "",
         fault.tick_offset,
         fault.flip_bit,
         fault.flip_word
         ));
    begin_run(skews);
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < 40; i++) stims.push_back(stim_with(-1, null));
    for (int k = 0; k < LANES; k++) begin
      if (k == lone) continue;
      for (int i = 8; i < 11; i++) stims[i].fault[k] = dead_fault();
    end
    stims[9].fault[lone] = fault;
    play(stims);
    settle();
    expect_model(stims[9].slot.out_of_sync == ~(8'h01 << lone), $sformatf(
                 "lane %0d alone in sync for the faulty frame", lone));
    expect_model(stims[9].slot.adopted, "the tick number of the lane left adopted");
    for (int k = 0; k < LANES; k++)
      expect_model(env.align.in_sync(k), $sformatf("lane %0d back at the end", k));
    end_run();
  endtask

  virtual task body();
    for (int number = 0; number < ROUNDS; number++) round(number);
  endtask
endclass

initial begin
  static wv_test_rx_lone_tick test = new();
  tests.push_back(test);
end
