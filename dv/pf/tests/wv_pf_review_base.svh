`ifndef WV_PF_REVIEW_BASE_SVH
`define WV_PF_REVIEW_BASE_SVH

// Scenarios start from reset and use calo frames with no valid object or with a calo input error,
// so an output frame follows from the track frame its pass reads, without linking or PUPPI.
virtual class wv_pf_review_test extends wv_pf_test;

  // output words seen on the pins
  bit [63:0] tx_data[longint];
  bit [3:0] tx_sideband[longint];

  // word-15 slots of the bad track frames of the scenario
  longint bad_ends[$];

  // pass settings in use
  int quality_min;
  int dz_max;
  int pt_max;

  function new(string name);
    super.new(name);
  endfunction

  task watch_tx();
    forever begin
      @(negedge env.vif.clk);
      #4;
      if (env.vif.tx_valid === 1'b1) begin
        tx_data[env.vif.cycle] = env.vif.tx_data;
        tx_sideband[env.vif.cycle] = env.vif.tx_sideband;
      end
    end
  endtask

  // quiet lanes, then reset, so both slots are empty, slot 0 is next and every counter is zero
  task fresh();
    env.settle();
    env.reset_dut(4);
    bad_ends.delete();
    quality_min = 1;
    dz_max = 32;
    pt_max = 65535;
  endtask

  // frames

  function wv_pf_frame quiet_calo(bit [15:0] tick);
    wv_pf_frame frame = env.stim.calo_frame(tick, 1);
    bit [11:0] flags = frame.flags();
    for (int k = 0; k < JETS; k++) frame.data[k][30] = 1'b0;
    for (int k = 0; k < CLUSTERS; k++) frame.data[JETS+k][50] = 1'b0;
    flags[5] = 1'b0;
    frame.set_flags(flags);
    frame.seal();
    return frame;
  endfunction

  // every object valid and lane flags clear, for a pass that must ignore the frame
  function wv_pf_frame busy_calo(bit [15:0] tick);
    wv_pf_frame frame = env.stim.calo_frame(tick, 1);
    bit [11:0] flags = frame.flags();
    for (int k = 0; k < JETS; k++) frame.data[k][30] = 1'b1;
    for (int k = 0; k < CLUSTERS; k++) frame.data[JETS+k][50] = 1'b1;
    flags[0] = 1'b0;
    flags[5] = 1'b0;
    frame.set_flags(flags);
    frame.seal();
    return frame;
  endfunction

  function wv_pf_frame track_frame(bit [15:0] tick, int pt_low = 0, int pt_high = 65535,
                                   int valid_percent = 80, int quality_low = 0);
    wv_pf_frame frame = new();
    int vertex = env.rng.range(-400, 400);
    for (int j = 0; j < TRACKS; j++) begin
      bit [59:0] payload = 60'(env.rng.next64());
      int z0 = env.rng.chance(70) ? vertex + env.rng.range(-48, 48) : env.rng.range(-512, 511);
      payload[15:0] = 16'(env.rng.range(pt_low, pt_high));
      payload[21:16] = 6'(env.rng.below(64));
      payload[27:22] = 6'(env.rng.below(64));
      payload[37:28] = 10'(z0);
      payload[40:38] = 3'(env.rng.range(quality_low, 7));
      payload[41] = env.rng.chance(50);
      payload[42] = env.rng.chance(valid_percent);
      frame.data[j][59:0] = payload;
      frame.sideband[j] = 4'(env.rng.next64());
    end
    frame.data[0][52:43] = 10'(vertex);
    frame.data[0][53] = env.rng.chance(85);
    frame.set_tick(tick);
    frame.set_lane_id(TRACK_LANE_ID_RESET);
    frame.seal();
    return frame;
  endfunction

  function longint place(wv_pf_frame frame, longint e, wv_pf_fault fault = null);
    return env.track().place_frame(e - (WORDS - 1), frame, fault);
  endfunction

  function wv_pf_fault track_fault(wv_pf_fault_kind_e kind);
    return env.stim.make_fault(kind, TRACK);
  endfunction

  // expectations

  function int signed10(bit [9:0] value);
    return value[9] ? int'(value) - 1024 : int'(value);
  endfunction

  function bit used(wv_pf_frame frame, int j);
    return frame.data[j][42] && int'(frame.data[j][40:38]) >= quality_min;
  endfunction

  // with no valid object every used track is unlinked, so a fake when above TRACK_PT_MAX
  function bit [29:0] charged(wv_pf_frame frame, int j);
    bit [59:0] payload = frame.data[j][59:0];
    int pt = payload[15:0];
    int difference = signed10(payload[37:28]) - signed10(frame.data[0][52:43]);
    bit primary = !frame.data[0][53] || (difference <= dz_max && -difference <= dz_max);
    bit [2:0] kind = primary ? 3'd1 : 3'd3;
    if (!used(frame, j) || pt > pt_max) return '0;
    return {payload[41], kind, payload[27:22], payload[21:16], pt > 16383 ? 14'h3FFF : 14'(pt)};
  endfunction

  function int fakes(wv_pf_frame frame);
    int count = 0;
    for (int j = 0; j < TRACKS; j++) begin
      if (used(frame, j) && int'(frame.data[j][15:0]) > pt_max) count++;
    end
    return count;
  endfunction

  function bit no_vertex(wv_pf_frame frame);
    return frame != null && !frame.data[0][53];
  endfunction

  // flag bit 3 rule: a bad track frame, dropped or not, with its word-15 slot in p - 18 to p - 2
  function bit error_near(longint p);
    foreach (bad_ends[i]) if (bad_ends[i] >= p - 18 && bad_ends[i] <= p - 2) return 1;
    return 0;
  endfunction

  // the output frame of the calo frame whose word 15 was in cycle c, its pass reading tracks
  // (null for none)
  function void expect_frame(string what, longint c, bit [15:0] tick, bit [11:0] flags,
                             wv_pf_frame tracks);
    longint first = c + env.latency;
    bit [15:0] tick_seen = '0;
    bit [11:0] flags_seen = '0;
    int bad_words = 0;
    for (int w = 0; w < WORDS; w++) begin
      longint cycle = first + w;
      bit [59:0] payload = '0;
      if (!tx_data.exists(cycle)) begin
        check(0, $sformatf("%s: no output word %0d in cycle %0d", what, w, cycle));
        return;
      end
      if (tracks != null && w < 8) payload = {charged(tracks, 2 * w + 1), charged(tracks, 2 * w)};
      if (tx_data[cycle] != {4'(w), payload}) bad_words++;
      if (w < 4) tick_seen[15-4*w-:4] = tx_sideband[cycle];
      if (w >= 5 && w < 8) flags_seen[11-4*(w-5)-:4] = tx_sideband[cycle];
    end
    check(tick_seen == tick, $sformatf("%s: output tick %04h, expected %04h", what, tick_seen, tick
          ));
    check(tx_sideband[first+4] == OUT_LANE_ID_RESET, $sformatf(
          "%s: output lane ID %0h", what, tx_sideband[first+4]));
    check(flags_seen == flags, $sformatf(
          "%s: output flags %03h, expected %03h", what, flags_seen, flags));
    check(bad_words == 0, $sformatf(
          "%s: %0d output words differ from the %s",
          what,
          bad_words,
          tracks == null ? "empty frame" : "candidates of the frame read"
          ));
  endfunction

  // the pass of a calo frame as sent, word 15 in c, reading tracks or none
  function void expect_pass(string what, wv_pf_frame calo, longint c, wv_pf_frame tracks,
                            bit calo_error = 0);
    bit [11:0] calo_flags = calo.flags();
    bit [11:0] flags = '0;
    bit missing = !calo_error && tracks == null;
    flags[FLAG_LANE_ERROR] = calo_flags[0];
    flags[FLAG_CALO_ERROR] = calo_error;
    flags[FLAG_TRACK_MISSING] = missing;
    flags[FLAG_TRACK_ERROR] = missing && error_near(c + env.track_wait + 1);
    flags[FLAG_NO_VERTEX] = no_vertex(tracks);
    expect_frame(what, c, calo.tick(), flags, tracks);
  endfunction

  task expect_counter(string what, int counter, longint unsigned value);
    bit [31:0] data;
    env.read_reg(counter_address(counter), data);
    check(data == value, $sformatf(
          "%s: %s reads %0d, expected %0d", what, counter_name(counter), data, value));
  endtask

  task expect_status(string what, longint setup, bit [31:0] value);
    bit [31:0] data;
    wv_pf_apb_result_t result;
    env.wait_until(setup);
    env.read(REG_STATUS, data, result);
    check(result.setup == setup, $sformatf(
          "%s: STATUS read set up in cycle %0d, planned for %0d", what, result.setup, setup));
    check(data == value, $sformatf(
          "%s: STATUS set up in cycle %0d reads %03h, expected %03h", what, setup, data, value));
  endtask

  function int used_at(int offset);
    return env.model.stat($sformatf("used at offset %0d", offset));
  endfunction

endclass

`endif
