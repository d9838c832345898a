class wv_env;
  virtual wv_dv_if vif;
  wv_random rng;
  wv_random noise;
  wv_model model;
  wv_header header;
  wv_lane_tx lanes[LANES];
  wv_gt_rx gt;
  wv_apb_host apb;
  bit eg_enable;
  bit spy_enable;

  // traffic
  int skew[LANES];
  bit traffic_on;
  bit draining;
  longint next_word0;
  bit [15:0] next_tick;
  wv_stim stims[$];
  int fill;
  wv_towers template;
  wv_align align;
  int stim_count;
  wv_slot last_sent;
  longint reset_release;
  int lookahead;

  localparam int FILL_ZERO = 0;
  localparam int FILL_RANDOM = 1;
  localparam int FILL_SPARSE = 2;
  localparam int FILL_TEMPLATE = 3;

  function new(virtual wv_dv_if vif, bit eg_enable, bit spy_enable, bit [63:0] seed);
    this.vif = vif;
    this.eg_enable = eg_enable;
    this.spy_enable = spy_enable;
    rng = new(seed);
    noise = new(seed ^ 64'hA5A5_0F0F_3C3C_9696);
    model = new(eg_enable, spy_enable);
    header = new();
    foreach (lanes[k]) lanes[k] = new(k);
    gt  = new(vif, model);
    apb = new(vif, model);
    foreach (skew[k]) skew[k] = 0;
    fill = FILL_SPARSE;
    align = new(model);
    model.align = align;
    stim_count = 0;
    lookahead = 2;
    traffic_on = 0;
  endfunction

  function longint now();
    return vif.cycle;
  endfunction

  task wait_cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  // until the falling edge of the given cycle
  task wait_until(longint cycle);
    if (vif.cycle > cycle)
      check(0, $sformatf("wait for cycle %0d, already at %0d", cycle, vif.cycle));
    while (vif.cycle < cycle) @(negedge vif.clk);
  endtask

  // one step per cycle at the falling edge: sample the outputs, then drive the inputs
  task run();
    forever begin
      @(negedge vif.clk);
      step(vif.cycle);
    end
  endtask

  function void step(longint cycle);
    bit [7:0] valid;
    logic [7:0][63:0] data;
    logic [7:0][3:0] sideband;
    gt.sample(cycle);
    while (traffic_on && cycle + lookahead >= next_word0) begin
      if (draining && stims.size() == 0) begin
        traffic_on = 0;
        break;
      end
      send_tick(cycle);
    end
    for (int k = 0; k < LANES; k++) begin
      bit lane_valid;
      bit [63:0] lane_data;
      bit [3:0] lane_sideband;
      int lane_tag;
      lanes[k].word_at(cycle, lane_valid, lane_data, lane_sideband, lane_tag);
      if (lane_valid && vif.rst_n === 1'b1)
        align.arrive(cycle, k, lane_data, lane_sideband, lane_tag);
      valid[k] = lane_valid;
      data[k] = lane_valid ? lane_data : noise.next64();
      sideband[k] = lane_valid ? lane_sideband : 4'(noise.next64());
    end
    vif.rx_valid = valid;
    vif.rx_data = data;
    vif.rx_sideband = sideband;

    // the aligner model runs a cycle behind, so every APB write of a cycle is known to it
    if (vif.rst_n === 1'b1 && cycle - 1 >= reset_release) align.step(cycle - 1);
    model.spy.advance(cycle - 1);
  endfunction

  // asserted for the given number of cycles; traffic stops and the model forgets the frames in flight
  task reset_dut(int cycles = 4);
    @(negedge vif.clk);
    vif.rst_n = 0;
    apb.in_reset_window = 1;
    traffic_on = 0;
    foreach (lanes[k]) lanes[k].flush(vif.cycle);
    gt.abort();
    model.reset(vif.cycle);
    stims.delete();
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1;
    reset_release = vif.cycle;
    align.reset(reset_release);
    last_sent = null;
    @(negedge vif.clk);
    @(negedge vif.clk);
    apb.in_reset_window = 0;
    model.reset(reset_release + 2);
  endtask

  // continuous traffic from the next cycles on; queued stimuli first, fill after them
  function void start_traffic(bit [15:0] first_tick);
    next_word0 = vif.cycle + lookahead + 2;
    next_tick = first_tick;
    traffic_on = 1;
    draining = 0;
    model.idle_since_reset = 0;
  endfunction

  function void queue(wv_stim stim);
    stims.push_back(stim);
  endfunction

  // towers for a tick that the test left to the environment
  function wv_towers fill_towers();
    wv_towers towers = new();
    case (fill)
      FILL_ZERO: towers.clear();
      FILL_RANDOM: towers.fill_random(rng, 0, RAW_MAX);
      FILL_TEMPLATE: towers = template.copy();
      default: towers.fill_sparse(rng, 1200, 12, 30000);
    endcase
    return towers;
  endfunction

  // bits 64 to 67 are the sideband nibble
  static function void flip(wv_frame frame, int word, int position);
    if (position < 64) frame.data[word][position] ^= 1'b1;
    else frame.sideband[word][position-64] ^= 1'b1;
  endfunction

  // the frames of one tick on every lane, and the slot planned for it, whose alignment fields the
  // aligner model fills when it reads the tick
  function void send_tick(longint cycle);
    wv_stim stim;
    wv_slot slot = new();
    bit [15:0] tick;
    int tag = stim_count++;
    if (stims.size() > 0) stim = stims.pop_front();
    else stim = new();
    if (stim.towers == null) stim.towers = fill_towers();
    tick = stim.tick_given ? stim.tick : next_tick;
    next_tick = tick + 1;
    next_word0 += stim.delay;
    slot.index = -1;
    slot.tick = tick;
    slot.towers = stim.towers.copy();
    slot.t_cycle = -1;
    for (int k = 0; k < LANES; k++) begin
      wv_lane_fault fault = stim.fault[k];
      wv_frame frame;
      bit [15:0] shown = tick;
      slot.word0[k]  = -1;
      slot.word15[k] = -1;
      if (fault != null && fault.dead) continue;
      if (fault != null) shown = tick + 16'(fault.tick_offset);
      frame = lane_frame(k, stim.towers, shown, stim.flags);
      if (fault != null) begin
        if (fault.lane_id >= 0) frame.set_lane_id(4'(fault.lane_id));
        if (fault.index_word >= 0) frame.data[fault.index_word][63:60] = 4'(fault.index_value);
        frame.seal();
        if (fault.flip_word >= 0 && fault.flip_bit >= 0)
          flip(frame, fault.flip_word, fault.flip_bit);
        foreach (fault.extra_words[i]) flip(frame, fault.extra_words[i], fault.extra_bits[i]);
        if (fault.skew != -1000) skew[k] = fault.skew;
      end
      lanes[k].push_frame(frame, next_word0 + skew[k] + (fault != null ? fault.delay : 0),
                          fault != null ? fault.gap_word : -1, fault != null ? fault.gap_cycles : 0,
                          tag, slot.word0[k], slot.word15[k], fault != null ? fault.drop_word : -1,
                          fault != null ? fault.repeat_word : -1,
                          fault != null ? fault.last_word : WORDS - 1);

      // planned t_T: the latest word 15, which is exact for static skew without faults
      if (slot.word15[k] > slot.t_cycle) slot.t_cycle = slot.word15[k];
    end
    next_word0 += 16;
    align.plan(tag, slot);
    stim.slot = slot;
    stim.sent = 1;
    last_sent = slot;
  endfunction

  // no new ticks after the queued ones
  function void stop_traffic();
    draining = 1;
  endfunction

  task wait_sent(wv_stim stim);
    while (!stim.sent) @(negedge vif.clk);
  endtask

  task wait_received(wv_slot slot);
    longint limit = slot.t_cycle + LATENCY + WORDS + 64;
    while (!slot.received && !slot.dropped && vif.cycle < limit) @(negedge vif.clk);
  endtask

  // the slot of a tick read since the last reset, or null
  function wv_slot slot_of_tick(bit [15:0] tick);
    for (int i = model.done.size() - 1; i >= 0; i--) begin
      wv_slot slot = model.done[i];
      if (slot.t_cycle < reset_release) break;
      if (slot.finished && slot.tick == tick) return slot;
    end
    return null;
  endfunction

  // cycles from the last word 15 of the lanes that delivered a tick, all but those left out,
  // to the given cycle, or UNKNOWN when the model has not read the tick, no lane delivered it or a
  // lane that delivered had no word 15 in place
  function longint latency_from_words(bit [15:0] tick, longint cycle, bit [7:0] left_out);
    wv_slot slot = slot_of_tick(tick);
    longint last = -1;
    if (slot == null) return UNKNOWN;
    for (int k = 0; k < LANES; k++) begin
      if (left_out[k]) continue;
      if (slot.word15[k] < 0) return UNKNOWN;
      if (slot.word15[k] > last) last = slot.word15[k];
    end
    return last < 0 ? UNKNOWN : cycle - last;
  endfunction

  // registers by name, addresses from the C header
  function bit [15:0] address(string name, int first = -1, int second = -1);
    return header.address(name, first, second);
  endfunction

  task write_reg(string name, bit [31:0] data, int first = -1, int second = -1);
    wv_apb_result_t result;
    apb.write(address(name, first, second), data, result);
  endtask

  task read_reg(string name, output bit [31:0] data, input int first = -1, input int second = -1);
    wv_apb_result_t result;
    apb.read(address(name, first, second), data, result);
  endtask

  // every staging word of the set, back to back
  task write_coefficients(wv_coef_set set);
    wv_apb_result_t result;
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) begin
        apb.write(address("COEF_A", r, col), set.word_a(r, col), result);
        apb.write(address("COEF_B", r, col), set.word_b(r, col), result);
        apb.write(address("PEDESTAL", r, col), set.word_pedestal(r, col), result);
      end
    end
  endtask

  task write_coefficient_rows(wv_coef_set set, int rows[$]);
    wv_apb_result_t result;
    foreach (rows[i]) begin
      for (int col = 0; col < COLS; col++) begin
        apb.write(address("COEF_A", rows[i], col), set.word_a(rows[i], col), result);
        apb.write(address("COEF_B", rows[i], col), set.word_b(rows[i], col), result);
        apb.write(address("PEDESTAL", rows[i], col), set.word_pedestal(rows[i], col), result);
      end
    end
  endtask

  task commit(output wv_apb_result_t result);
    bit [7:0] enables = 8'(model.value_at(model.lane_enable_changes, 64'h7FFF_FFFF_FFFF_FFFF));
    apb.write(address("CTRL"), {21'h0, 1'b0, 1'b1, 1'b0, enables}, result);
  endtask

  // every counter against the model, each read where no event is near
  task check_counters();
    check_counter("FRAMES_SENT", -1);
    check_counter("ADOPTIONS", -1);
    check_counter("STRETCHES", -1);
    for (int k = 0; k < LANES; k++) begin
      check_counter("CRC_ERR", k);
      check_counter("FRAMING_ERR", k);
      check_counter("SLIP", k);
      check_counter("SKEW_ERR", k);
    end
  endtask

  task check_counter(string name, int lane);
    bit ambiguous = 1;
    int unsigned expected;
    bit [31:0] value;
    wv_apb_result_t result;
    int tries = 0;
    while (1) begin
      expected = model.counter_value(name, lane < 0 ? 0 : lane, vif.cycle, ambiguous);
      if (!ambiguous || tries > 64) break;
      tries++;
      @(negedge vif.clk);
    end
    check(!ambiguous, $sformatf("%s[%0d]: no quiet cycle to read it", name, lane));
    apb.read(address(name, lane), value, result);
    check(
        value == expected, $sformatf(
        "%s%s: %0d, expected %0d", name, lane >= 0 ? $sformatf("[%0d]", lane) : "", value, expected
        ));
  endtask

  // traffic stops after the queued ticks, and every frame due by the last tick sent has come; the
  // aligner goes on reading ticks without lanes, and the model expects their frames too
  task drain();
    longint limit;
    stop_traffic();
    while (traffic_on) @(negedge vif.clk);
    if (last_sent != null) begin
      limit = last_sent.t_cycle + 4 * WORDS + LATENCY + WORDS;
      while (!last_sent.received && !last_sent.dropped && vif.cycle < limit) @(negedge vif.clk);
    end
    limit = vif.cycle + 2;
    while (vif.cycle < limit) @(negedge vif.clk);
    foreach (model.slots[i]) begin
      check(model.slots[i].t_cycle + LATENCY + WORDS + 2 >= vif.cycle, $sformatf(
            "no frame for tick %0d, due in cycle %0d",
            model.slots[i].tick,
            model.slots[i].t_cycle + LATENCY
            ));
    end
    last_sent = null;
  endtask

  task finish();
    drain();
  endtask

  task configure(wv_coef_set set);
    wv_apb_result_t result;
    write_coefficients(set);
    commit(result);
  endtask

  task write_thresholds(wv_thresholds thr);
    write_reg("JET_THR", thr.jet);
    write_reg("EG_THR", thr.eg);
    write_reg("EM_CUT", thr.em_cut);
    write_reg("ISO_THR", thr.iso);
    write_reg("HT_THR", thr.ht);
  endtask
endclass
