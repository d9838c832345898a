// random traffic on both lanes, one tick at a time
class wv_pf_traffic;
  bit on = 0;
  // idle cycles between calo frames
  int gap_low = 0;
  int gap_high = 0;
  // track frame end e relative to c + W, drawn per tick unless steady
  int offset_low = -9;
  int offset_high = -9;
  bit steady = 1;
  int offset = -9;
  // lane errors and track lane events, in percent of ticks
  int calo_fault_percent = 0;
  int track_fault_percent = 0;
  int missing_percent = 0;
  int repeat_percent = 0;
  int wrong_tick_percent = 0;
  int junk_percent = 0;
endclass

// bench environment
class wv_pf_env;
  virtual wv_pf_dv_if vif;
  int track_wait;
  int latency;
  wv_pf_random rng;
  wv_pf_random noise;
  wv_pf_stim stim;
  wv_pf_model model;
  wv_pf_lane_tx lanes[LANES];
  wv_pf_apb_host apb;
  wv_pf_tx_checker tx_checker;
  wv_pf_traffic traffic;
  wv_pf_header header;
  bit header_loaded;

  // reset cycles of the block
  bit reset_low;
  bit reset_request;
  int reset_length;
  longint release_at;
  longint normal_from;
  int resets;
  bit cycle_normal;
  wv_pf_word_t sent[LANES];
  longint calo_starts[$];

  // calo frames are placed up to LOOKAHEAD cycles ahead, and LEAD cycles ahead at a start
  localparam int LOOKAHEAD = 72;
  localparam int LEAD = 40;

  function new(virtual wv_pf_dv_if vif, int track_wait, bit [63:0] seed);
    this.vif = vif;
    this.track_wait = track_wait;
    latency = track_wait + LATENCY_EXTRA;
    rng = new(seed);
    noise = new(seed ^ 64'h5DEE_CE66_D1CE_0F0F);
    stim = new(rng);
    model = new(track_wait);
    for (int lane = 0; lane < LANES; lane++) lanes[lane] = new(lane, rng);
    apb = new(vif, model, noise);
    tx_checker = new(vif, model);
    traffic = new();
    header = new();
    header_loaded = 0;
    reset_low = 1;
    reset_request = 0;
    release_at = 4;
    normal_from = release_at + 2;
    resets = 0;
  endfunction

  function longint now();
    return vif.cycle;
  endfunction

  function wv_pf_lane_tx calo();
    return lanes[CALO];
  endfunction

  function wv_pf_lane_tx track();
    return lanes[TRACK];
  endfunction

  // tests run one time unit after the rising edge, so a request made in cycle n is driven in n
  task wait_cycles(int count);
    repeat (count) begin
      @(posedge vif.clk);
      #1;
    end
  endtask

  task wait_until(longint cycle);
    if (now() > cycle)
      check(0, $sformatf("bench: wait for cycle %0d, already at %0d", cycle, now()));
    while (now() < cycle) wait_cycles(1);
  endtask

  task run();
    forever begin
      @(negedge vif.clk);
      drive(vif.cycle);
      #3;
      sample (vif.cycle);
    end
  endtask

  // inputs of the cycle
  function void drive(longint cycle);
    if (reset_request && !reset_low) begin
      reset_low = 1;
      reset_request = 0;
      release_at = cycle + reset_length;
      normal_from = release_at + 2;
      resets++;
      vif.rst_n = 1'b0;
    end
    cycle_normal = !reset_low && cycle >= normal_from;
    apb.drive(cycle, cycle_normal, normal_from);
    generate_traffic(cycle);
    sent[CALO] = lanes[CALO].next(cycle);
    sent[TRACK] = lanes[TRACK].next(cycle);
    vif.calo_rx_valid = sent[CALO].valid;
    vif.calo_rx_data = sent[CALO].valid ? sent[CALO].data : noise.next64();
    vif.calo_rx_sideband = sent[CALO].valid ? sent[CALO].sideband : 4'(noise.next64());
    vif.track_rx_valid = sent[TRACK].valid;
    vif.track_rx_data = sent[TRACK].valid ? sent[TRACK].data : noise.next64();
    vif.track_rx_sideband = sent[TRACK].valid ? sent[TRACK].sideband : 4'(noise.next64());
    if (reset_low && cycle == release_at) begin
      vif.rst_n = 1'b1;
      reset_low = 0;
    end
  endfunction

  // outputs of the cycle, then the model
  function void sample (longint cycle);
    tx_checker.sample(cycle, cycle_normal);
    apb.sample(cycle, cycle_normal, normal_from);
    if (cycle_normal)
      model.step(cycle, sent[CALO], sent[TRACK], apb.write_done, apb.done_addr, apb.done_data);
    else model.reset(cycle);
  endfunction

  // calo frames are placed ahead of time, so a track frame can lead its calo frame
  function void generate_traffic(longint cycle);
    while (traffic.on && lanes[CALO].next_free() <= cycle + LOOKAHEAD) begin
      wv_pf_pair pair = stim.next_pair();
      wv_pf_fault fault = null;
      int gap = rng.range(traffic.gap_low, traffic.gap_high);
      longint s;
      longint s_track;
      if (traffic.junk_percent > 0) lanes[CALO].push_junk(gap, traffic.junk_percent);
      else lanes[CALO].push_idle(gap);
      s = lanes[CALO].next_free();
      if (s < cycle + LEAD) s = cycle + LEAD;

      // an offset drawn per tick moves the calo frame later in half the ticks whose track
      // frame would overlap the one before, so that smaller offsets still occur at full rate
      if (!traffic.steady) traffic.offset = rng.range(traffic.offset_low, traffic.offset_high);
      if (!traffic.steady && s + track_wait + traffic.offset < lanes[TRACK].next_free() &&
          rng.chance(
              50
          )) begin
        s = lanes[TRACK].next_free() - track_wait - traffic.offset;
      end
      if (rng.chance(traffic.calo_fault_percent)) fault = stim.random_fault(CALO);
      void'(lanes[CALO].place_frame(s, pair.calo, fault));
      planned(s);

      // track frame of the same tick
      s_track = s + track_wait + traffic.offset;
      if (rng.chance(traffic.missing_percent)) continue;
      if (s_track < lanes[TRACK].next_free()) s_track = lanes[TRACK].next_free();
      if (s_track > s + track_wait + traffic.offset + WORDS) continue;
      if (traffic.junk_percent > 0) begin
        lanes[TRACK].push_junk(int'(s_track - lanes[TRACK].next_free()), traffic.junk_percent);
      end
      if (rng.chance(traffic.wrong_tick_percent)) begin
        pair.track.set_tick(pair.tick + 16'(rng.range(1, 65535)));
        pair.track.seal();
      end
      fault = null;
      if (rng.chance(traffic.track_fault_percent)) fault = stim.random_fault(TRACK);
      void'(lanes[TRACK].place_frame(s_track, pair.track, fault));
      if (rng.chance(traffic.repeat_percent)) begin
        void'(lanes[TRACK].place_frame(lanes[TRACK].next_free() + rng.range(0, 3), pair.track));
      end
    end
  endfunction

  // traffic from now on; the offset is e - (c + W) of the track frames
  function void start_traffic(int gap_low = 0, int gap_high = 0, int offset_low = -9,
                              int offset_high = -9);
    traffic.gap_low = gap_low;
    traffic.gap_high = gap_high;
    traffic.offset_low = offset_low;
    traffic.offset_high = offset_high;
    traffic.steady = offset_low == offset_high;
    traffic.offset = rng.range(offset_low, offset_high);
    traffic.on = 1;
  endfunction

  function void stop_traffic();
    traffic.on = 0;
  endfunction

  function void planned(longint s);
    calo_starts.push_back(s);
    if (calo_starts.size() > 64) void'(calo_starts.pop_front());
  endfunction

  // word-0 slot of the first calo frame placed to start in the cycle given or later
  function longint next_calo_start(longint from);
    foreach (calo_starts[i]) if (calo_starts[i] >= from) return calo_starts[i];
    return NEVER;
  endfunction

  // one tick in queue style: the calo frame after a gap, later when the track lane is still busy,
  // and its track frame at the offset
  function longint send_tick(wv_pf_pair pair, int gap = 0, int offset = -9,
                             wv_pf_fault calo_fault = null, wv_pf_fault track_fault = null,
                             bit with_track = 1);
    longint s;
    lanes[CALO].push_idle(gap);
    s = lanes[CALO].next_free();
    if (s < now() + LEAD) s = now() + LEAD;
    if (with_track && track_start(s, offset) < lanes[TRACK].next_free()) begin
      s = lanes[TRACK].next_free() - track_wait - offset;
    end
    void'(lanes[CALO].place_frame(s, pair.calo, calo_fault));
    planned(s);
    if (with_track) begin
      void'(lanes[TRACK].place_frame(track_start(s, offset), pair.track, track_fault));
    end
    return s;
  endfunction

  // the test waits while more than the given cycles of traffic are queued
  task keep_up(int cycles = 96);
    while (lanes[CALO].next_free() > now() + cycles || lanes[TRACK].next_free() > now() + cycles) begin
      wait_cycles(1);
    end
  endtask

  // direct placement, cycles relative to a calo frame's word-0 slot s
  function longint pass_start(longint s);
    return s + WORDS + track_wait;
  endfunction

  function longint track_start(longint s, int offset);
    return s + track_wait + offset;
  endfunction

  // words first to last of a frame in their own slots from s, so first > 0 starts it back-dated
  function void place_words(int lane, longint s, wv_pf_frame frame, int first,
                            int last = WORDS - 1);
    for (int w = first; w <= last; w++) lanes[lane].put(s + w, frame.data[w], frame.sideband[w]);
  endfunction

  // a quiet lane and model, and a base cycle far enough ahead for any placement
  task settle();
    drain();
    wait_cycles(track_wait + 4);
  endtask

  function longint base(int lead = 64);
    return now() + lead;
  endfunction

  task start();
    string path;
    check(crc_engine_ok(), "bench: CRC engine fails its check value");
    if (!$value$plusargs("wv_pf_regs=%s", path)) path = "sw/wv_pf_regs.h";
    header_loaded = header.load(path);
    if (!header_loaded)
      note($sformatf("register header %s not found, addresses of the specification used", path));
    wait_until(normal_from);
  endtask

  // returns in the first cycle after the block has left reset
  task reset_dut(int cycles = 4);
    reset_length  = cycles < 1 ? 1 : cycles;
    reset_request = 1;
    wait_cycles(1);
    wait_until(normal_from);
  endtask

  // apb transfers
  task wait_done(wv_pf_apb_request request);
    while (!request.done) wait_cycles(1);
  endtask

  task write(bit [15:0] addr, bit [31:0] data, output wv_pf_apb_result_t result);
    wv_pf_apb_request request = apb.start(1, addr, data);
    wait_done(request);
    result = request.result;
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output wv_pf_apb_result_t result);
    wv_pf_apb_request request = apb.start(0, addr, '0);
    wait_done(request);
    result = request.result;
    data   = result.rdata;
  endtask

  task write_reg(bit [15:0] addr, bit [31:0] data);
    wv_pf_apb_result_t result;
    write(addr, data, result);
  endtask

  task read_reg(bit [15:0] addr, output bit [31:0] data);
    wv_pf_apb_result_t result;
    read(addr, data, result);
  endtask

  task write_setting(int setting, bit [31:0] value);
    write_reg(setting_address(setting), value);
  endtask

  // one read of every counter and of STATUS
  task check_counters();
    bit [31:0] value;
    for (int counter = 0; counter < COUNTERS; counter++) read_reg(counter_address(counter), value);
    read_reg(REG_STATUS, value);
  endtask

  // a random value for a setting, at its edges now and then
  function bit [31:0] random_setting(int setting);
    bit [31:0] mask = setting_mask(setting);
    if (rng.chance(8)) return rng.chance(50) ? 0 : mask;
    case (setting)
      DZ_MAX: return rng.range(0, 120);
      QUALITY_MIN: return rng.below(8);
      R_EM2: return rng.chance(70) ? rng.range(0, 40) : rng.bits(13);
      R_HAD2: return rng.chance(70) ? rng.range(0, 300) : rng.bits(13);
      R0_2: return rng.chance(70) ? rng.range(0, 400) : rng.bits(13);
      RMIN2: return rng.chance(70) ? rng.range(0, 8) : rng.bits(13);
      TRACK_PT_MAX: return rng.chance(60) ? rng.range(100, 5000) : rng.bits(16);
      ELE_TOL_SHIFT: return rng.below(32);
      PHOTON_PT_MIN, NEUTRAL_PT_MIN, OUT_PT_MIN:
      return rng.chance(70) ? rng.range(0, 200) : rng.magnitude(21);
      default: return rng.chance(70) ? rng.range(0, 160) : rng.bits(8);
    endcase
  endfunction

  task random_settings();
    for (int setting = 0; setting < SETTINGS; setting++) begin
      write_setting(setting, random_setting(setting));
    end
    write_reg(REG_CTRL, rng.chance(75) ? CTRL_PUPPI_EN : 0);
    write_reg(REG_OUT_LANE_ID, rng.bits(4));
  endtask

  task drain();
    stop_traffic();
    while (lanes[CALO].pending() || lanes[TRACK].pending() || !apb.idle()) wait_cycles(1);
    while (model.busy(now())) wait_cycles(1);
    wait_cycles(2);
  endtask

  task finish();
    drain();
    check(model.expected.size() == 0, $sformatf(
          "%0d predicted words were never checked", model.expected.size()));
  endtask

  function void report();
    string line = "";
    foreach (model.stats[what]) line = {line, $sformatf(" %s %0d,", what, model.stats[what])};
    note($sformatf(
         "tx words %0d, frames %0d, APB transfers %0d, resets %0d",
         tx_checker.words_checked,
         tx_checker.frames_checked,
         apb.transfers,
         resets
         ));
    note($sformatf("model:%s", line));
  endfunction
endclass
