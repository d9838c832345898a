// random faults on every lane over many ticks, then every lane back for a clean run at full rate
class wv_test_rx_stress extends wv_align_test;
  int ticks;

  function new();
    super.new("rx_stress");
  endfunction

  function wv_lane_fault random_fault(wv_stim stims[$], int i, int lane);
    wv_lane_fault fault = new();
    case (env.rng.below(
        8
    ))
      0, 1: begin
        fault.flip_word = env.rng.below(WORDS);
        fault.flip_bit  = env.rng.below(68);
      end
      2: begin
        fault.flip_word = env.rng.below(WORDS);
        fault.flip_bit  = 60 + env.rng.below(8);
        if (fault.flip_bit >= 64 && fault.flip_word >= 8) fault.flip_word -= 8;
      end
      3: begin
        if (env.rng.chance(50)) fault.lane_id = (lane + 1 + env.rng.below(15)) % 16;
        else begin
          fault.index_word  = env.rng.below(WORDS);
          fault.index_value = (fault.index_word + 1 + env.rng.below(15)) % 16;
        end
      end
      4: fault.tick_offset = env.rng.chance(50) ? env.rng.range(1, 3) : -env.rng.range(1, 3);
      5: begin
        int last = i + env.rng.range(1, 4);
        fault.dead = 1;
        for (int j = i + 1; j < last && j < stims.size(); j++) begin
          stims[j].fault[lane] = new();
          stims[j].fault[lane].dead = 1;
        end
      end
      6: begin
        fault.gap_word   = env.rng.below(WORDS);
        fault.gap_cycles = env.rng.range(1, 3);
      end
      default: begin
        fault.dead = 1;
        if (i + 1 < stims.size()) begin
          stims[i+1].fault[lane] = new();
          stims[i+1].fault[lane].skew = env.rng.range(-8, 16);
        end
      end
    endcase
    note($sformatf(
         "rx_stress: stimulus %0d lane %0d: flip %0d/%0d, lane ID %0d, index %0d/%0d, tick %0d, dead %0d, gap %0d/%0d",
         i,
         lane,
         fault.flip_word,
         fault.flip_bit,
         fault.lane_id,
         fault.index_word,
         fault.index_value,
         fault.tick_offset,
         fault.dead,
         fault.gap_word,
         fault.gap_cycles
         ));
    return fault;
  endfunction

  virtual task body();
    int skews[LANES];
    wv_stim stims[$];
    int tail;
    if (!$value$plusargs("ticks=%d", ticks)) ticks = 800;
    foreach (skews[k]) skews[k] = env.rng.range(0, 8);
    begin_run(skews);
    env.lookahead = 20;
    env.fill = env.FILL_RANDOM;
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < ticks + 48; i++) stims.push_back(stim_with(-1, null));
    for (int i = 6; i < ticks; i++) begin

      // now and then every lane jumps to another tick number, which the aligner adopts
      if (env.rng.chance(1)) begin
        stims[i].tick_given = 1;
        stims[i].tick = 16'(env.rng.below(65536));
        note($sformatf("rx_stress: stimulus %0d jumps to tick %0d", i, stims[i].tick));
      end
      for (int k = 0; k < LANES; k++) begin
        if (stims[i].fault[k] == null && env.rng.chance(4))
          stims[i].fault[k] = random_fault(stims, i, k);
      end
    end

    // every lane dies for two ticks and returns within the deskew range, then a clean run
    for (int k = 0; k < LANES; k++) begin
      stims[ticks].fault[k] = dead_fault();
      stims[ticks+1].fault[k] = dead_fault();
      stims[ticks+2].fault[k] = new();
      stims[ticks+2].fault[k].skew = env.rng.range(0, 8);
    end
    foreach (stims[i]) env.queue(stims[i]);

    // while the faults play, a lane is disabled for a few ticks now and then
    while (!stims[ticks-1].sent) begin
      int lane = env.rng.below(LANES);
      env.wait_cycles(16 * env.rng.range(20, 60));
      if (stims[ticks-1].sent) break;
      env.write_reg("CTRL", 32'(8'hFF & ~(8'h01 << lane)));
      note($sformatf("rx_stress: lane %0d disabled in cycle %0d", lane, env.now()));
      env.wait_cycles(16 * env.rng.range(1, 4) + env.rng.below(16));
      env.write_reg("CTRL", 32'h0000_00FF);
    end
    env.wait_sent(stims[$]);
    settle();
    note($sformatf(
         "rx_stress: %0d stretches, %0d skips, %0d restarts, %0d adoptions, %0d slips, %0d refusals",
         env.align.stretches,
         env.align.skips,
         env.align.restarts,
         env.align.adoptions,
         slips(),
         refusals()
         ));

    // the last ticks at full rate: every lane delivers and the read point stays
    tail = env.model.done.size() - 10;
    for (int i = tail; i < env.model.done.size(); i++) begin
      wv_slot slot = env.model.done[i];
      expect_model(
          slot.lane_fail == 0 && !slot.stretched && !slot.moved && (i == tail ||
                   slot.t_cycle == env.model.done[i-1].t_cycle + 16),
          $sformatf("tick %0d of the clean run read at full rate from every lane", slot.tick));
    end
    end_run();
    env.lookahead = 2;
  endtask
endclass

initial begin
  static wv_test_rx_stress test = new();
  tests.push_back(test);
end
