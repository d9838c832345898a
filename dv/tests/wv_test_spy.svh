class wv_test_spy extends wv_test;

  localparam int SOURCE_TX = 8;
  localparam int ENTRIES = 128;
  localparam int POLL_LIMIT = 64;

  bit [63:0] entry_data[ENTRIES];
  bit [3:0] entry_sideband[ENTRIES];
  int busy_reads;

  function new();
    super.new("spy");
  endfunction

  task arm(int source, int frames, output longint done);
    wv_apb_result_t result;
    env.apb.write(env.address("SPY_CTRL"), {23'h0, 1'b1, 1'b0, 3'(frames - 1), 4'(source)}, result);
    done = result.done;
  endtask

  task read_ctrl(output bit [31:0] value);
    env.read_reg("SPY_CTRL", value);
  endtask

  // DONE within the poll limit, and reads of the window answer PSLVERR until then
  task wait_done(int source, int frames, string label);
    bit [31:0] value;
    bit finished = 0;
    for (int poll = 0; poll < POLL_LIMIT; poll++) begin
      read_ctrl(value);
      check(
          value[6:0] == {3'(frames - 1), 4'(source)} && value[8] == 1'b0 && value[31:18] == '0 &&
            value[15:9] == '0 && value[7] == 1'b0,
          $sformatf("%s: SPY_CTRL %08h", label, value));
      check(value[16] != value[17], $sformatf(
            "%s: SPY_CTRL %08h, BUSY and DONE both %0d", label, value, value[16]));
      if (value[17]) begin
        finished = 1;
        break;
      end
      if (poll % 4 == 1) check_busy_read(label);
      env.wait_cycles(8);
    end
    check(finished, $sformatf("%s: the capture did not finish", label));
  endtask

  // a spy read during a capture answers with PSLVERR
  task check_busy_read(string label);
    wv_apb_result_t result;
    bit [31:0] value;
    int entry = env.rng.range(0, ENTRIES - 1);
    bit [31:0] status;
    env.apb.read(env.address("SPY_LO", entry), value, result);
    read_ctrl(status);
    if (status[16]) begin
      busy_reads++;
      check(result.slverr, $sformatf(
            "%s: read of SPY_LO[%0d] during the capture, no PSLVERR", label, entry));
    end
  endtask

  task read_entries(int first, int count);
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] sideband;
    wv_apb_result_t result;
    for (int e = first; e < first + count; e++) begin
      env.apb.read(env.address("SPY_LO", e), low, result);
      check(!result.slverr, $sformatf("SPY_LO[%0d] after DONE answered PSLVERR", e));
      env.apb.read(env.address("SPY_HI", e), high, result);
      check(!result.slverr, $sformatf("SPY_HI[%0d] after DONE answered PSLVERR", e));
      env.apb.read(env.address("SPY_SB", e), sideband, result);
      check(!result.slverr, $sformatf("SPY_SB[%0d] after DONE answered PSLVERR", e));
      check(sideband[31:4] == '0, $sformatf("SPY_SB[%0d] %08h has reserved bits set", e, sideband));
      entry_data[e] = {high, low};
      entry_sideband[e] = sideband[3:0];
    end
  endtask

  function void compare_entry(int e, bit [63:0] data, bit [3:0] sideband, string label);
    check(entry_data[e] == data && entry_sideband[e] == sideband, $sformatf(
          "%s: spy entry %0d holds %016h/%h, expected %016h/%h",
          label,
          e,
          entry_data[e],
          entry_sideband[e],
          data,
          sideband
          ));
  endfunction

  function wv_stim busy_stim();
    wv_stim stim = new();
    stim.towers = new();
    stim.towers.fill_sparse(env.rng, 1500, 20, 32767);
    stim.flags = 12'(env.rng.range(0, 4095));
    return stim;
  endfunction

  task queue_stims(int count, ref wv_stim stims[$]);
    stims.delete();
    for (int i = 0; i < count; i++) begin
      stims.push_back(busy_stim());
      env.queue(stims[i]);
    end
  endtask

  // words of input lane k as read at the read point, for the ticks after the one armed in
  task capture_lane(int lane, int frames);
    wv_stim stims[$];
    longint armed;
    string label = $sformatf("lane %0d, %0d frames", lane, frames);
    queue_stims(frames + 3, stims);
    env.wait_sent(stims[0]);
    env.wait_until(stims[0].slot.t_cycle - 6);
    arm(lane, frames, armed);
    wait_done(lane, frames, label);
    read_entries(0, 16 * frames);
    for (int f = 0; f < frames; f++) begin
      wv_slot  slot = stims[1+f].slot;
      wv_frame frame = lane_frame(lane, slot.towers, slot.tick, stims[1+f].flags);
      for (int w = 0; w < WORDS; w++)
      compare_entry(16 * f + w, frame.data[w], frame.sideband[w], label);
    end
  endtask

  // output frames after the one armed in, as they left on the pins
  task capture_output(int frames, int restart_after);
    wv_stim stims[$];
    longint armed;
    int first_captured = 1;
    string label = $sformatf("output lane, %0d frames", frames);
    queue_stims(frames + restart_after + 3, stims);
    env.wait_sent(stims[0]);
    env.wait_until(stims[0].slot.t_cycle + LATENCY + 6);
    arm(SOURCE_TX, frames, armed);
    if (restart_after > 0) begin
      bit [31:0] value;
      env.wait_until(stims[restart_after].slot.t_cycle + LATENCY + 6);
      read_ctrl(value);
      check(value[16], $sformatf(
            "%s: SPY_CTRL %08h, no capture running before the restart", label, value));
      arm(SOURCE_TX, frames, armed);
      first_captured = restart_after + 1;
      label = {label, ", restarted"};
    end
    wait_done(SOURCE_TX, frames, label);
    for (int f = 0; f < frames; f++) begin
      env.wait_received(stims[first_captured+f].slot);
      check(stims[first_captured+f].slot.received, $sformatf("%s: frame %0d never came", label, f));
    end
    read_entries(0, 16 * frames);
    for (int f = 0; f < frames; f++) begin
      wv_slot slot = stims[first_captured+f].slot;
      if (!slot.received) continue;
      for (int w = 0; w < WORDS; w++) begin
        compare_entry(16 * f + w, slot.actual.data[w], slot.actual.sideband[w], label);
      end
    end
  endtask

  virtual task body();
    wv_coef_set set = new();
    bit [31:0] value;
    bit [63:0] kept_data[ENTRIES];
    bit [3:0] kept_sideband[ENTRIES];
    longint armed;

    // without the spy buffer its registers answer with PSLVERR
    if (!env.spy_enable) begin
      wv_apb_result_t result;
      env.read_reg("BUILD", value);
      check(value[1] == 1'b0, $sformatf("BUILD %08h shows the spy buffer", value));
      env.apb.write(env.address("SPY_CTRL"), {23'h0, 1'b1, 1'b0, 3'd0, 4'd8}, result);
      check(result.slverr, "write of SPY_CTRL without the spy buffer, no PSLVERR");
      env.apb.read(env.address("SPY_CTRL"), value, result);
      check(result.slverr && value == '0, $sformatf(
            "read of SPY_CTRL without the spy buffer: pslverr %0d, %08h", result.slverr, value));
      foreach (entry_data[e]) begin
        if (e % 13 != 0) continue;
        env.apb.read(env.address("SPY_LO", e), value, result);
        check(result.slverr, $sformatf("read of SPY_LO[%0d] without the spy buffer, no PSLVERR", e
              ));
        env.apb.read(env.address("SPY_HI", e), value, result);
        check(result.slverr, $sformatf("read of SPY_HI[%0d] without the spy buffer, no PSLVERR", e
              ));
        env.apb.read(env.address("SPY_SB", e), value, result);
        check(result.slverr, $sformatf("read of SPY_SB[%0d] without the spy buffer, no PSLVERR", e
              ));
      end
      return;
    end

    read_ctrl(value);
    check(value == '0, $sformatf("SPY_CTRL %08h after reset, expected 0", value));
    set.fill_physical(env.rng);
    env.configure(set);
    env.write_reg("JET_THR", 200);
    env.write_reg("EG_THR", 100);
    env.start_traffic(16'h5A00);
    env.wait_cycles(16 * 8);

    capture_lane(0, 1);
    capture_lane(5, 3);
    capture_lane(7, 2);
    capture_lane(2, 2);
    capture_lane(4, 1);
    capture_lane(6, 4);
    capture_output(8, 0);
    capture_output(2, 2);

    // a shorter capture leaves the older entries alone
    capture_output(8, 0);
    kept_data = entry_data;
    kept_sideband = entry_sideband;
    capture_lane(3, 1);
    read_entries(16, ENTRIES - 16);
    for (int e = 16; e < ENTRIES; e++)
      compare_entry(e, kept_data[e], kept_sideband[e], "older contents");

    // a source that is no stream records nothing and never finishes
    arm(11, 2, armed);
    env.wait_cycles(16 * 4);
    read_ctrl(value);
    check(value[16] && !value[17], $sformatf("SPY_CTRL %08h after arming source 11", value));
    kept_data = entry_data;
    kept_sideband = entry_sideband;
    capture_lane(1, 1);
    read_entries(16, ENTRIES - 16);
    for (int e = 16; e < ENTRIES; e++)
      compare_entry(e, kept_data[e], kept_sideband[e], "after source 11");
    check(busy_reads > 0, "no spy read was made during a capture");
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_spy test = new();
  tests.push_back(test);
end
