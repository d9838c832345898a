// random faults on every lane over many ticks, then every lane back for a clean run at full rate
class wv_test_rx_stress extends wv_align_test;
  int ticks;

  // knobs of the wider stress tests that extend this one; the defaults are the faults of rx_stress
  int fault_percent = 4;
  int fault_kinds = 8;
  int double_percent = 0;
  int burst_percent = 0;
  int shift_percent = 0;
  int toggle_low = 20;
  int toggle_high = 60;
  int toggle_lanes = 1;
  int short_percent = 0;
  int point_percent = 0;
  int realign_percent = 0;
  int return_ticks = 2;
  bit status_poll = 0;
  int word_percent = 0;
  bit word_moves = 0;
  int status_reads = 0;

  // cycles by which delays and gaps have pushed each lane late since its last dead frame
  int late[LANES];
  int planned_skew[LANES];

  function new(string name = "rx_stress");
    super.new(name);
  endfunction

  // one fault of the given kind added to a lane's frame; kinds 8 to 10 belong to the wider tests
  function void add_fault(wv_lane_fault fault, wv_stim stims[$], int i, int lane, int kind);
    case (kind)
      0, 1: begin
        int word = env.rng.below(WORDS);
        int bit_position = env.rng.below(68);
        if (fault.flip_word >= 0) fault.add_bit_error(word, bit_position);
        else begin
          fault.flip_word = word;
          fault.flip_bit  = bit_position;
        end
      end
      2: begin
        int word = env.rng.below(WORDS);
        int bit_position = 60 + env.rng.below(8);
        if (bit_position >= 64 && word >= 8) word -= 8;
        if (fault.flip_word >= 0) fault.add_bit_error(word, bit_position);
        else begin
          fault.flip_word = word;
          fault.flip_bit  = bit_position;
        end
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
        late[lane] = 0;
      end
      6: begin
        fault.gap_word   = env.rng.below(WORDS);
        fault.gap_cycles = env.rng.range(1, 3);
        late[lane] += fault.gap_cycles;
      end
      7: begin
        fault.dead = 1;
        late[lane] = 0;
        if (i + 1 < stims.size()) begin
          stims[i+1].fault[lane] = new();
          stims[i+1].fault[lane].skew = env.rng.range(-8, 16);
          planned_skew[lane] = stims[i+1].fault[lane].skew;
        end
      end
      8: begin
        fault.delay = env.rng.range(1, 10);
        late[lane] += fault.delay;
      end
      9: begin
        fault.gap_word   = WORDS - 3 + env.rng.below(3);
        fault.gap_cycles = env.rng.range(1, 10);
        late[lane] += fault.gap_cycles;
      end
      default: begin
        int choice = env.rng.below(word_moves ? 4 : 3);
        case (choice)
          0: fault.drop_word = env.rng.below(WORDS);
          1: begin
            fault.repeat_word = env.rng.below(WORDS);
            late[lane] += 1;
          end
          2: fault.last_word = env.rng.below(WORDS - 1);

          // a frame cut short leaves room for the next one to come earlier
          default: begin
            fault.last_word = env.rng.below(WORDS - 1);
            late[lane] = 0;
            if (i + 1 < stims.size() && stims[i+1].fault[lane] == null) begin
              stims[i+1].fault[lane] = new();
              stims[i+1].fault[lane].skew = env.rng.range(-8, 16);
              planned_skew[lane] = stims[i+1].fault[lane].skew;
            end
          end
        endcase
      end
    endcase
  endfunction

  // a random fault, now and then with a second one in the same frame
  function wv_lane_fault random_fault(wv_stim stims[$], int i, int lane, int kind = -1);
    wv_lane_fault fault = new();
    if (kind < 0) begin
      if (word_percent > 0 && env.rng.chance(word_percent)) kind = 10;
      else kind = env.rng.below(fault_kinds);
    end

    // a lane pushed far late dies for a tick instead, so the final run can still catch up
    if (fault_kinds > 8 && late[lane] > 16 && (kind == 6 || kind >= 8)) kind = 5;
    add_fault(fault, stims, i, lane, kind);
    if (double_percent > 0 && !fault.dead && env.rng.chance(double_percent)) begin
      int second = env.rng.below(fault_kinds);
      if (second == 5 || second == 7 || late[lane] > 16 && (second == 6 || second >= 8)) second = 0;
      add_fault(fault, stims, i, lane, second);
    end
    note($sformatf(
         "%s: stimulus %0d lane %0d: flip %0d/%0d%s, lane ID %0d, index %0d/%0d, tick %0d, dead %0d, gap %0d/%0d, delay %0d, words %0d/%0d/%0d",
         name,
         i,
         lane,
         fault.flip_word,
         fault.flip_bit,
         fault.extra_words.size() > 0 ? $sformatf(
             " and %0d/%0d", fault.extra_words[0], fault.extra_bits[0]
         ) : "",
         fault.lane_id,
         fault.index_word,
         fault.index_value,
         fault.tick_offset,
         fault.dead,
         fault.gap_word,
         fault.gap_cycles,
         fault.delay,
         fault.drop_word,
         fault.repeat_word,
         fault.last_word
         ));
    return fault;
  endfunction

  // the lane expected to set the read point: the latest by its planned skew and lateness
  function int latest_lane();
    int lane = 0;
    for (int k = 1; k < LANES; k++)
    if (planned_skew[k] + late[k] > planned_skew[lane] + late[lane]) lane = k;
    return lane;
  endfunction

  // several lanes go wrong in one tick: one kind on all of them, mixed kinds, or every lane but one
  // dead for a few ticks around a fault on the lane left
  function void add_burst(wv_stim stims[$], int i);
    int order[LANES];
    int size = env.rng.range(2, LANES);
    int style = env.rng.below(3);
    int kind = env.rng.below(fault_kinds);
    foreach (order[k]) order[k] = k;
    for (int k = LANES - 1; k > 0; k--) begin
      int other = env.rng.below(k + 1);
      int swap = order[k];
      order[k] = order[other];
      order[other] = swap;
    end
    if (style == 2) begin
      int length = env.rng.range(1, 3);
      int lone = order[0];
      int hit = i + env.rng.below(length);
      for (int k = 0; k < LANES; k++) begin
        if (k == lone) continue;
        for (int j = i; j < i + length && j < stims.size(); j++)
        if (stims[j].fault[k] == null) stims[j].fault[k] = dead_fault();
        late[k] = 0;
      end
      if (hit < stims.size() && stims[hit].fault[lone] == null) begin
        int kinds[5] = '{0, 2, 3, 4, 6};
        stims[hit].fault[lone] = random_fault(stims, hit, lone, kinds[env.rng.below(5)]);
      end
      note($sformatf(
           "%s: stimulus %0d: every lane but %0d dead for %0d ticks", name, i, lone, length));
      return;
    end
    note($sformatf("%s: stimulus %0d: burst on %0d lanes", name, i, size));
    for (int n = 0; n < size; n++) begin
      int lane = order[n];
      if (stims[i].fault[lane] == null)
        stims[i].fault[lane] = random_fault(stims, i, lane, style == 0 ? kind : -1);
    end

    // lanes that all show one wrong tick number can outvote the rest
    if (style == 0 && kind == 4) begin
      int offset = 0;
      for (int n = 0; n < size; n++) if (offset == 0) offset = stims[i].fault[order[n]].tick_offset;
      for (int n = 0; n < size; n++)
      if (stims[i].fault[order[n]].tick_offset != 0) stims[i].fault[order[n]].tick_offset = offset;
      note($sformatf("%s: stimulus %0d: every tick offset of the burst is %0d", name, i, offset));
    end
  endfunction

  // the read-point lane is delayed, or dies for a tick and returns at another skew
  function void shift_latest(wv_stim stims[$], int i);
    int lane = latest_lane();
    if (stims[i].fault[lane] != null) return;
    if (env.rng.chance(50) && late[lane] <= 16)
      stims[i].fault[lane] = random_fault(stims, i, lane, 8);
    else stims[i].fault[lane] = random_fault(stims, i, lane, 7);
  endfunction

  // the lane read with read delay 1 now, or a random lane when none is
  function int read_point_lane();
    for (int k = 0; k < LANES; k++) if (env.align.read_delay(k) == 1) return k;
    return env.rng.below(LANES);
  endfunction

  // the given cycles, with STATUS read now and then when the knob is on; the aligner state and the
  // in-sync mask are compared once the model has decided the tick of the read
  task wait_polling(int cycles);
    longint last = env.now() + cycles;
    if (!status_poll) begin
      env.wait_cycles(cycles);
      return;
    end
    while (env.now() + 60 < last) begin
      wv_apb_result_t result;
      bit [31:0] value;
      bit [1:0] state;
      bit [7:0] in_sync;
      env.wait_cycles(env.rng.range(1, 24));
      env.apb.read(env.address("STATUS"), value, result);
      env.wait_cycles(WORDS + 4);
      if (!env.align.status_at(result.setup, state, in_sync)) continue;
      status_reads++;
      check(value[1:0] == state && value[15:8] == in_sync, $sformatf(
            "STATUS %08h in cycle %0d: expected state %0d, in sync %08b",
            value,
            result.setup,
            state,
            in_sync
            ));
    end
    if (env.now() < last) env.wait_until(last);
  endtask

  // until the access cycle of a write would fall between row 15 and a later row 0, that is in the
  // gap of a stretch or a skip, or for at most 40 ticks
  task wait_move_gap();
    wv_align align = env.align;
    for (int waited = 0; waited < 16 * 40; waited++) begin
      if (align.state == align.RUN && align.decided && align.next_row0 > align.row0 + 16 &&
          env.now() + 1 > align.row0 + 15 && env.now() + 1 < align.next_row0)
        break;
      env.wait_cycles(1);
    end
  endtask

  virtual task body();
    int skews[LANES];
    wv_stim stims[$];
    int tail;
    if (!$value$plusargs("ticks=%d", ticks)) ticks = 800;
    void'($value$plusargs("fault_percent=%d", fault_percent));
    void'($value$plusargs("double_percent=%d", double_percent));
    void'($value$plusargs("burst_percent=%d", burst_percent));
    void'($value$plusargs("shift_percent=%d", shift_percent));
    void'($value$plusargs("realign_percent=%d", realign_percent));
    void'($value$plusargs("fault_kinds=%d", fault_kinds));
    void'($value$plusargs("toggle_low=%d", toggle_low));
    void'($value$plusargs("toggle_high=%d", toggle_high));
    void'($value$plusargs("toggle_lanes=%d", toggle_lanes));
    void'($value$plusargs("short_percent=%d", short_percent));
    void'($value$plusargs("point_percent=%d", point_percent));
    foreach (skews[k]) skews[k] = env.rng.range(0, 8);
    foreach (skews[k]) begin
      planned_skew[k] = skews[k];
      late[k] = 0;
    end
    begin_run(skews);
    env.lookahead = 20;
    env.fill = env.FILL_RANDOM;
    env.start_traffic(16'(env.rng.below(65536)));
    for (int i = 0; i < ticks + 24 * return_ticks; i++) stims.push_back(stim_with(-1, null));
    for (int i = 6; i < ticks; i++) begin

      // now and then every lane jumps to another tick number, which the aligner adopts
      if (env.rng.chance(1)) begin
        stims[i].tick_given = 1;
        stims[i].tick = 16'(env.rng.below(65536));

        // in the wider tests half the jumps land just before the tick number wraps
        if (fault_kinds > 8 && env.rng.chance(50)) stims[i].tick = 16'hFFF8 + 16'(env.rng.below(8));
        note($sformatf("%s: stimulus %0d jumps to tick %0d", name, i, stims[i].tick));
      end
      if (burst_percent > 0 && env.rng.chance(burst_percent)) add_burst(stims, i);
      if (shift_percent > 0 && env.rng.chance(shift_percent)) shift_latest(stims, i);
      for (int k = 0; k < LANES; k++) begin
        if (stims[i].fault[k] == null && env.rng.chance(fault_percent))
          stims[i].fault[k] = random_fault(stims, i, k);
      end
    end

    // every lane dies for a few ticks and returns within the deskew range, then a clean run
    for (int k = 0; k < LANES; k++) begin
      for (int j = 0; j < return_ticks; j++) stims[ticks+j].fault[k] = dead_fault();
      stims[ticks+return_ticks].fault[k] = new();
      stims[ticks+return_ticks].fault[k].skew = env.rng.range(0, 8);
    end
    foreach (stims[i]) env.queue(stims[i]);

    // while the faults play, lanes are disabled for a while now and then, or the aligner realigns
    while (!stims[ticks-1].sent) begin
      bit [7:0] mask = 8'h01 << env.rng.below(LANES);
      int pause;
      wait_polling(16 * env.rng.range(toggle_low, toggle_high));
      if (stims[ticks-1].sent) break;
      if (point_percent > 0 && env.rng.chance(point_percent)) mask = 8'h01 << read_point_lane();
      if (toggle_lanes > 1)
        for (int n = env.rng.below(toggle_lanes); n > 0; n--) mask |= 8'h01 << env.rng.below(LANES);
      if (realign_percent > 0 && env.rng.chance(realign_percent)) begin
        if (env.rng.chance(50)) mask = 8'h00;
        if (env.rng.chance(50)) wait_move_gap();
        env.write_reg("CTRL", 32'h0000_0100 | 32'(8'hFF & ~mask));
        note($sformatf("%s: realign with lanes %08b disabled in cycle %0d", name, mask, env.now()));
      end else begin
        env.write_reg("CTRL", 32'(8'hFF & ~mask));
        note($sformatf("%s: lanes %08b disabled in cycle %0d", name, mask, env.now()));
      end
      pause = 16 * env.rng.range(1, 4) + env.rng.below(16);
      if (short_percent > 0 && env.rng.chance(short_percent)) pause = env.rng.range(1, 20);
      wait_polling(pause);
      env.write_reg("CTRL", 32'h0000_00FF);
    end
    env.wait_sent(stims[$]);
    settle();
    note($sformatf(
         "%s: %0d stretches, %0d skips, %0d restarts, %0d adoptions, %0d slips, %0d refusals, %0d STATUS reads checked",
         name,
         env.align.stretches,
         env.align.skips,
         env.align.restarts,
         env.align.adoptions,
         slips(),
         refusals(),
         status_reads
         ));
    if (status_poll) expect_model(status_reads > 0, "STATUS read and checked");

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
