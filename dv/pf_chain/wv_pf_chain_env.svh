// one tick as the two lanes carry it, and the correlator's frame for it
class wv_pf_tick;
  bit [15:0] tick;
  wv_pf_collision collision;
  bit puppi_en;
  wv_stim stim;
  longint track_first = -1;
  longint track_e = -1;
  wv_frame track;
  longint trigger_c = -1;
  longint calo_c = -1;
  bit calo_good;
  wv_frame calo;
  longint out_first = -1;
  wv_frame out;

  function string describe();
    return $sformatf(
        "tick %04h (collision %0d, calo word 15 in %0d, track word 15 in %0d)",
        tick,
        collision == null ? -1 : collision.id,
        calo_c,
        track_e
    );
  endfunction
endclass

// the trigger processor's environment, the track lane, the correlator's reference model and the
// bench's own receivers of the calo lane and of the correlator's output lane
class wv_pf_chain_env;
  wv_env trigger;
  virtual wv_pf_dv_if vif;
  wv_pf_reference reference;
  wv_pf_settings settings;
  wv_lane_tx track_lane;
  wv_random noise;
  int track_wait;
  int latency;

  // cycles from the trigger processor's tx lane to the correlator's calo lane, and the lane ID
  // that the calo lane carries
  int calo_delay;
  bit [3:0] calo_lane_id;

  // e - (c + W) of every track frame, inside the window
  int offset;

  wv_pf_tick ticks[$];
  wv_pf_tick by_tick[int];
  wv_pf_tick by_c[longint];
  wv_pf_tick received[$];
  wv_pf_tick queued[$];
  int tags_seen;
  wv_pf_dv_pkg::wv_pf_word_t track_sent;
  wv_pf_collision quiet_collision;

  // calo frames as the frame rules start them
  bit calo_running;
  longint calo_s;
  longint calo_last_c;
  wv_frame calo_frame;
  bit calo_taken[WORDS];
  wv_pf_tick due[$];

  // output frame being received
  wv_pf_tick out_tick;
  int calo_frames;
  int out_frames;
  int windows_checked;
  int reported;

  function new(wv_env trigger, virtual wv_pf_dv_if vif, int track_wait, bit [63:0] seed);
    this.trigger = trigger;
    this.vif = vif;
    this.track_wait = track_wait;
    latency = track_wait + LATENCY_EXTRA;
    calo_delay = 0;
    calo_lane_id = 4'(TX_LANE_ID_RESET);
    offset = (WINDOW_EARLY + WINDOW_LATE) / 2;
    reference = new(vif, track_wait, seed);
    settings = new();
    track_lane = new(LANES);
    noise = new(seed ^ 64'h7AC4_1A9E_0000_5EED);
    quiet_collision = new(-1);
    tags_seen = 0;
    calo_running = 0;
    calo_last_c = -1000;
    calo_frames = 0;
    out_frames = 0;
    windows_checked = 0;
    reported = 0;
  endfunction

  function longint now();
    return vif.cycle;
  endfunction

  function longint normal_from();
    return trigger.reset_release + 2;
  endfunction

  function bit normal(longint cycle);
    return vif.rst_n === 1'b1 && cycle >= normal_from();
  endfunction

  // inputs at the falling edge, outputs and the model late in the cycle, as the correlator bench
  // does, because pready may follow penable within the cycle
  task run();
    forever begin
      @(negedge vif.clk);
      drive(vif.cycle);
      #3;
      sample (vif.cycle);
    end
  endtask

  function void drive(longint cycle);
    bit valid;
    bit [63:0] data;
    bit [3:0] sideband;
    int tag;
    while (tags_seen < trigger.stim_count) begin
      int seen = tags_seen++;
      if (trigger.align.planned.exists(seen)) plan_track(trigger.align.planned[seen], seen);
    end
    reference.drive(cycle, normal(cycle), normal_from());
    track_lane.word_at(cycle, valid, data, sideband, tag);
    track_sent.valid = valid;
    track_sent.data = data;
    track_sent.sideband = sideband;
    vif.track_rx_valid = valid;
    vif.track_rx_data = valid ? data : noise.next64();
    vif.track_rx_sideband = valid ? sideband : 4'(noise.next64());
  endfunction

  // the track frame of a tick that the trigger processor's environment has just planned
  function void plan_track(wv_slot slot, int tag);
    wv_pf_tick record;
    longint first;
    longint placed_first;
    longint placed_last;
    if (queued.size() > 0 && queued[0].stim.slot == slot) begin
      record = queued.pop_front();
    end else begin
      record = new();
      record.collision = null;
      record.puppi_en = settings.puppi_en;
    end
    record.tick = slot.tick;
    if (slot.t_cycle < 0) return;
    record.trigger_c = slot.t_cycle + TRIGGER_TO_WORD15;
    first = record.trigger_c + calo_delay + track_wait + offset - (WORDS - 1);
    record.track = record.collision != null ? record.collision.track_frame(slot.tick, noise) :
        quiet_collision.track_frame(slot.tick, noise);
    track_lane.push_frame(record.track, first, -1, 0, tag, placed_first, placed_last);
    check(placed_first == first, $sformatf(
          "bench: track frame of tick %04h placed in cycle %0d, planned for %0d",
          slot.tick,
          placed_first,
          first
          ));
    record.track_first = placed_first;
    record.track_e = placed_last;
    ticks.push_back(record);
    by_tick[slot.tick] = record;
    by_c[record.trigger_c+calo_delay] = record;
  endfunction

  function void sample (longint cycle);
    bit now_normal = normal(cycle);
    wv_pf_dv_pkg::wv_pf_word_t calo;
    calo.valid = vif.calo_rx_valid === 1'b1;
    calo.data = vif.calo_rx_data;
    calo.sideband = vif.calo_rx_sideband;
    reference.sample(cycle, now_normal, normal_from(), calo, track_sent);
    if (!now_normal) begin
      calo_running = 0;
      calo_last_c  = -1000;
      due.delete();
      out_tick = null;
      return;
    end
    receive_calo(cycle, calo);
    receive_out(cycle);
  endfunction

  // frame start and running frame of the correlator's calo receiver
  function void receive_calo(longint cycle, wv_pf_dv_pkg::wv_pf_word_t word);
    int index = word.data[63:60];
    if (calo_running) begin
      if (word.valid && index == cycle - calo_s) take_calo(index, word);
    end else if (word.valid && cycle - index > calo_last_c) begin
      calo_running = 1;
      calo_s = cycle - index;
      calo_last_c = calo_s + WORDS - 1;
      calo_frame = new();
      foreach (calo_taken[w]) begin
        calo_taken[w] = 0;
        calo_frame.data[w] = '0;
        calo_frame.sideband[w] = '0;
      end
      take_calo(index, word);
    end
    if (calo_running && cycle == calo_last_c) begin
      calo_running = 0;
      end_calo(cycle);
    end
  endfunction

  function void take_calo(int index, wv_pf_dv_pkg::wv_pf_word_t word);
    calo_taken[index] = 1;
    calo_frame.data[index] = word.data;
    calo_frame.sideband[index] = word.sideband;
  endfunction

  function void end_calo(longint c);
    wv_pf_tick record;
    bit good = calo_frame.crc_ok() && calo_frame.lane_id() == calo_lane_id;
    foreach (calo_taken[w]) good &= calo_taken[w];

    // a tick is found by the cycle of its frame first, because a bit error upstream can change
    // the tick number that the frame carries
    if (by_c.exists(c) && by_c[c].calo_c < 0) begin
      record = by_c[c];
    end else if (by_tick.exists(calo_frame.tick()) && by_tick[calo_frame.tick()].calo_c < 0) begin
      record = by_tick[calo_frame.tick()];
    end else begin
      record = new();
      record.tick = calo_frame.tick();
      record.collision = null;
      record.puppi_en = settings.puppi_en;
    end
    record.calo = calo_frame;
    record.calo_c = c;
    record.calo_good = good;
    due.push_back(record);
    calo_frames++;

    // the window of the correlator interface specification
    if (record.track_e >= 0) begin
      longint early = c + track_wait + WINDOW_EARLY;
      longint late = c + track_wait + WINDOW_LATE;
      check(record.track_e >= early && record.track_e <= late, $sformatf(
            "bench: %s outside the window %0d to %0d", record.describe(), early, late));
      windows_checked++;
    end
  endfunction

  function void complain(string what);
    reported++;
    if (reported <= 40) begin
      check(0, what);
    end else begin
      check_count++;
      error_count++;
    end
  endfunction

  // every output frame exactly L cycles after the word 15 of its calo frame, and nothing between
  function void receive_out(longint cycle);
    logic valid = vif.tx_valid;
    logic [63:0] data = vif.tx_data;
    logic [3:0] sideband = vif.tx_sideband;
    int w;
    if (out_tick == null && due.size() > 0 && due[0].calo_c + latency == cycle) begin
      out_tick = due.pop_front();
      out_tick.out_first = cycle;
      out_tick.out = new();
    end
    if (out_tick == null) begin
      if (valid !== 1'b0)
        complain($sformatf("tx_valid %b in cycle %0d, outside every frame", valid, cycle));
      return;
    end
    w = int'(cycle - out_tick.out_first);
    if (valid !== 1'b1 || data[63:60] !== 4'(w) || $isunknown(data) || $isunknown(sideband)) begin
      complain($sformatf(
               "cycle %0d, word %0d of the frame of %s: tx_valid %b, data %016h, sideband %h",
               cycle,
               w,
               out_tick.describe(),
               valid,
               data,
               sideband
               ));
    end
    out_tick.out.data[w] = data;
    out_tick.out.sideband[w] = sideband;
    if (w < WORDS - 1) return;
    check(out_tick.out.crc_ok(), $sformatf(
          "frame of %s: CRC %08h, computed %08h",
          out_tick.describe(),
          out_tick.out.crc_field(),
          out_tick.out.compute_crc()
          ));
    check(out_tick.out.tick() == out_tick.calo.tick(), $sformatf(
          "frame of %s: tick number %04h", out_tick.describe(), out_tick.out.tick()));
    check(out_tick.out.lane_id() == 4'(OUT_LANE_ID), $sformatf(
          "frame of %s: lane ID %h, expected %h",
          out_tick.describe(),
          out_tick.out.lane_id(),
          4'(OUT_LANE_ID)
          ));
    out_frames++;
    received.push_back(out_tick);
    out_tick = null;
  endfunction

  task wait_cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  // a tick of the trigger processor with a collision, or quiet towers when collision is null
  function wv_pf_tick queue(wv_pf_collision collision, bit puppi_en, wv_towers quiet);
    wv_pf_tick record = new();
    record.collision = collision;
    record.puppi_en = puppi_en;
    record.stim = new(collision != null ? collision.towers.copy() : quiet.copy());
    if (collision != null) queued.push_back(record);
    trigger.queue(record.stim);
    return record;
  endfunction

  // transfers through the correlator bench's requester; the request is made after the rising
  // edge, so its setup cycle is the next and the same in every simulator
  task transfer(bit write, bit [15:0] addr, bit [31:0] data,
                output wv_pf_dv_pkg::wv_pf_apb_result_t result);
    wv_pf_dv_pkg::wv_pf_apb_request request;
    @(posedge vif.clk);
    #1;
    request = reference.request(write, addr, data);
    while (!request.done) @(negedge vif.clk);
    result = request.result;
  endtask

  task write(bit [15:0] addr, bit [31:0] data);
    wv_pf_dv_pkg::wv_pf_apb_result_t result;
    transfer(1, addr, data, result);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    wv_pf_dv_pkg::wv_pf_apb_result_t result;
    transfer(0, addr, '0, result);
    data = result.rdata;
  endtask

  // every setting written, then read back against the reference model
  task configure_correlator();
    bit [15:0] addr  [$];
    bit [31:0] data  [$];
    bit [31:0] value;
    settings.registers(addr, data);
    foreach (addr[i]) write(addr[i], data[i]);
    foreach (addr[i]) read(addr[i], value);
  endtask

  // the trigger processor goes on reading ticks after its lanes stop, so a realign sends it to idle
  // once its last frame has come; then every correlator frame due must come
  task finish();
    longint limit;
    longint last_word;
    trigger.drain();
    trigger.write_reg("CTRL", {23'h0, 1'b1, 8'(trigger.model.lane_enable_at(vif.cycle))});
    limit = vif.cycle + DRAIN_LIMIT;
    last_word = vif.cycle;
    while (vif.cycle < limit && (vif.cycle - last_word < QUIET_CYCLES || calo_running ||
                                 due.size() > 0 || out_tick != null || !reference.idle() ||
                                 reference.busy(
        vif.cycle
    ))) begin
      @(negedge vif.clk);
      if (vif.calo_rx_valid !== 1'b0) last_word = vif.cycle;
    end
    check(!calo_running && due.size() == 0 && out_tick == null, $sformatf(
          "%0d correlator frames still due in cycle %0d", due.size() + (out_tick != null), vif.cycle
          ));
    check(reference.unchecked() == 0, $sformatf(
          "%0d words predicted by the reference model were never checked", reference.unchecked()));
  endtask
endclass
