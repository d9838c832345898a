module tb;
  import wv_pkg::*;
  import wv_rx_tb_pkg::*;

  localparam int EVENT_LAG = 24;
  localparam longint WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;
  logic [NUM_LANES-1:0] rx_valid;
  logic [NUM_LANES-1:0][DATA_W-1:0] rx_data;
  logic [NUM_LANES-1:0][SIDEBAND_W-1:0] rx_sideband;
  logic [NUM_LANES-1:0] ctrl_rx_lane_en;
  logic ctrl_rx_realign;
  raw_row_t rx_solver_row;
  logic rx_solver_rec_valid;
  tick_rec_t rx_solver_rec;
  align_state_e rx_ctrl_state;
  logic [NUM_LANES-1:0] rx_ctrl_in_sync;
  lane_events_t [NUM_LANES-1:0] rx_ctrl_lane_events;
  logic rx_ctrl_adopt;
  logic rx_ctrl_stretch;
  logic rx_spy_valid;
  logic [ROW_W-1:0] rx_spy_row;
  lane_word_t [NUM_LANES-1:0] rx_spy_words;

  wv_link_rx dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .rx_valid           (rx_valid),
      .rx_data            (rx_data),
      .rx_sideband        (rx_sideband),
      .ctrl_rx_lane_en    (ctrl_rx_lane_en),
      .ctrl_rx_realign    (ctrl_rx_realign),
      .rx_solver_row      (rx_solver_row),
      .rx_solver_rec_valid(rx_solver_rec_valid),
      .rx_solver_rec      (rx_solver_rec),
      .rx_ctrl_state      (rx_ctrl_state),
      .rx_ctrl_in_sync    (rx_ctrl_in_sync),
      .rx_ctrl_lane_events(rx_ctrl_lane_events),
      .rx_ctrl_adopt      (rx_ctrl_adopt),
      .rx_ctrl_stretch    (rx_ctrl_stretch),
      .rx_spy_valid       (rx_spy_valid),
      .rx_spy_row         (rx_spy_row),
      .rx_spy_words       (rx_spy_words)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  wv_rx_lane_tx tx[NUM_LANES];
  wv_rx_model model;

  longint cycle;
  int unsigned errors;
  int unsigned reported;
  int unsigned records_checked;
  int unsigned rows_checked;
  bit realign_request;
  bit trace;

  // a summary check reports even after the cycle checks have used up the report limit
  function automatic void fail(string text, bit summary = 1'b0);
    errors++;
    if (reported < 60 || summary) begin
      reported++;
      $error("cycle %0d: %s", cycle, text);
    end
  endfunction

  // what the model expects in this cycle, taken from its previous step
  bit exp_row_valid;
  int exp_row;
  bit exp_known[NUM_LANES];
  lane_word_t exp_word[NUM_LANES];
  bit exp_rec_valid;
  tick_rec_t exp_rec;
  logic [NUM_LANES-1:0] exp_in_sync;
  int exp_state_mask;

  // pulses seen on the receiver, matched against the model after a lag
  typedef struct {
    int     key;
    longint cycle;
  } pulse_t;
  pulse_t pulses[$];
  expected_event_t pending[$];

  // records, their row 0 cycles, slips and CRC errors seen on the receiver
  tick_rec_t dut_records[$];
  longint dut_record_row0[$];
  longint dut_row0;
  int unsigned dut_slips[NUM_LANES];
  int unsigned dut_crcs[NUM_LANES];

  // cycle in which each lane sent word 15 of the frame of a tick
  longint frame_end_cycle[NUM_LANES][logic [TICK_W-1:0]];

  function automatic string rec_text(tick_rec_t rec);
    return $sformatf(
        "tick %0d fail %b oos %b adopted %b stretched %b moved %b epoch %0d configured %b",
        rec.tick,
        rec.lane_fail,
        rec.out_of_sync,
        rec.adopted,
        rec.stretched,
        rec.moved,
        rec.epoch,
        rec.configured
    );
  endfunction

  function automatic void match_events(bit final_pass);
    longint horizon = final_pass ? cycle : cycle - EVENT_LAG;
    while (model.events.size() > 0) pending.push_back(model.events.pop_front());
    while (pulses.size() > 0 && pulses[0].cycle <= horizon) begin
      pulse_t pulse = pulses.pop_front();
      int found = -1;
      foreach (pending[i]) begin
        if (pending[i].key == pulse.key && pending[i].earliest <= pulse.cycle
            && pulse.cycle <= pending[i].deadline) begin
          found = i;
          break;
        end
      end
      if (found < 0)
        fail($sformatf("unexpected %s pulse in cycle %0d", event_name(pulse.key), pulse.cycle));
      else pending.delete(found);
    end
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (pending[i].deadline < horizon || final_pass) begin
        if (!pending[i].optional && pending[i].deadline < horizon)
          fail($sformatf(
               "no %s pulse in cycles %0d to %0d",
               event_name(
                   pending[i].key
               ),
               pending[i].earliest,
               pending[i].deadline
               ));
        pending.delete(i);
      end
    end
  endfunction

  function automatic void compare_outputs();
    // rows
    if (rx_solver_row.valid !== exp_row_valid) begin
      fail($sformatf(
           "row valid %b, expected %b (row %0d)", rx_solver_row.valid, exp_row_valid, exp_row));
    end else if (exp_row_valid) begin
      rows_checked++;
      if (rx_solver_row.row !== ROW_W'(exp_row))
        fail($sformatf("row %0d, expected %0d", rx_solver_row.row, exp_row));
      for (int k = 0; k < NUM_LANES; k++) begin
        if (!exp_known[k]) continue;
        if (rx_solver_row.towers[2*k] !== raw_tower_t'(exp_word[k].data[29:0])
            || rx_solver_row.towers[2*k+1] !== raw_tower_t'(exp_word[k].data[59:30]))
          fail($sformatf(
               "row %0d lane %0d towers %h %h, expected payload %h",
               exp_row,
               k,
               rx_solver_row.towers[2*k+1],
               rx_solver_row.towers[2*k],
               exp_word[k].data[59:0]
               ));
      end
    end
    if (rx_solver_row.valid === 1'b1 && rx_solver_row.row == '0) dut_row0 = cycle;
    if (rx_spy_valid !== exp_row_valid)
      fail($sformatf("spy valid %b, expected %b", rx_spy_valid, exp_row_valid));
    else if (exp_row_valid) begin
      if (rx_spy_row !== ROW_W'(exp_row))
        fail($sformatf("spy row %0d, expected %0d", rx_spy_row, exp_row));
      for (int k = 0; k < NUM_LANES; k++) begin
        if (exp_known[k] && rx_spy_words[k] !== exp_word[k])
          fail($sformatf("spy word of lane %0d is %h, expected %h", k, rx_spy_words[k], exp_word[k]
               ));
      end
    end

    // tick record
    if (rx_solver_rec_valid === 1'b1) begin
      dut_records.push_back(rx_solver_rec);
      dut_record_row0.push_back(dut_row0);
    end
    if (rx_solver_rec_valid !== exp_rec_valid) begin
      fail($sformatf(
           "record valid %b, expected %b%s",
           rx_solver_rec_valid,
           exp_rec_valid,
           exp_rec_valid ? {" with ", rec_text(
               exp_rec
           )} : ""
           ));
    end else if (exp_rec_valid) begin
      records_checked++;
      if (rx_solver_rec !== exp_rec)
        fail($sformatf("record %s, expected %s", rec_text(rx_solver_rec), rec_text(exp_rec)));
    end

    // aligner state and in-sync mask
    if (!exp_state_mask[rx_ctrl_state])
      fail($sformatf("aligner state %0d, expected mask %0d", rx_ctrl_state, exp_state_mask));
    if (rx_ctrl_in_sync !== exp_in_sync)
      fail($sformatf("in-sync mask %b, expected %b", rx_ctrl_in_sync, exp_in_sync));

    if (trace) begin
      if (rx_solver_row.valid && rx_solver_row.row == 0) $display("dut %0d: row 0", cycle);
      if (rx_solver_rec_valid) $display("dut %0d: record %s", cycle, rec_text(rx_solver_rec));
      if (!exp_state_mask[rx_ctrl_state]) $display("dut %0d: state %0d", cycle, rx_ctrl_state);
      if (rx_ctrl_lane_events != '0 || rx_ctrl_adopt || rx_ctrl_stretch)
        $display(
            "dut %0d: events %b adopt %b stretch %b",
            cycle,
            rx_ctrl_lane_events,
            rx_ctrl_adopt,
            rx_ctrl_stretch
        );
    end

    // event pulses
    for (int k = 0; k < NUM_LANES; k++) begin
      if (rx_ctrl_lane_events[k].crc === 1'b1) begin
        pulses.push_back('{k * 4 + EVENT_CRC, cycle});
        dut_crcs[k]++;
      end
      if (rx_ctrl_lane_events[k].framing === 1'b1)
        pulses.push_back('{k * 4 + EVENT_FRAMING, cycle});
      if (rx_ctrl_lane_events[k].slip === 1'b1) begin
        pulses.push_back('{k * 4 + EVENT_SLIP, cycle});
        dut_slips[k]++;
      end
      if (rx_ctrl_lane_events[k].skew === 1'b1) pulses.push_back('{k * 4 + EVENT_SKEW, cycle});
      if ($isunknown(rx_ctrl_lane_events[k])) fail($sformatf("lane %0d events unknown", k));
    end
    if (rx_ctrl_adopt === 1'b1) pulses.push_back('{EVENT_ADOPT, cycle});
    if (rx_ctrl_stretch === 1'b1) pulses.push_back('{EVENT_STRETCH, cycle});
    if ($isunknown({rx_ctrl_adopt, rx_ctrl_stretch, rx_ctrl_state, rx_ctrl_in_sync}))
      fail("aligner outputs unknown");
    match_events(1'b0);
  endfunction

  // one clock: check this cycle, drive the pins, step the model, then wait for the next cycle
  task automatic step();
    pin_t pins[NUM_LANES];
    if (rst_n) compare_outputs();
    for (int k = 0; k < NUM_LANES; k++) begin
      pins[k] = tx[k].next_pin();
      if (pins[k].valid && pins[k].frame_end) frame_end_cycle[k][pins[k].tick] = cycle;
      rx_valid[k] = pins[k].valid;
      rx_data[k] = pins[k].data;
      rx_sideband[k] = pins[k].sideband;
    end
    ctrl_rx_realign = realign_request;
    realign_request = 1'b0;
    if (rst_n) begin
      model.step(cycle, pins, ctrl_rx_lane_en, ctrl_rx_realign);
      exp_row_valid = model.exp_row_valid;
      exp_row = model.exp_row;
      exp_known = model.exp_known;
      exp_word = model.exp_word;
      exp_rec_valid = model.exp_rec_valid;
      exp_rec = model.exp_rec;
      exp_in_sync = model.exp_in_sync;
      exp_state_mask = model.state_mask;
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog expired");
      finish_test();
    end
    @(negedge clk);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic run_ticks(int ticks);
    int target = model.n_ticks + ticks;
    longint limit = cycle + 40 * ticks + 200;
    while (model.n_ticks < target && cycle < limit) step();
  endtask

  task automatic wait_run();
    longint limit = cycle + 400;
    while (!(model.state == ALIGN_RUN && model.r_cur >= 0) && cycle < limit) step();
    if (model.state != ALIGN_RUN) fail("the model never started");
  endtask

  // mid-tick, away from the boundaries that an enable or realign would race with
  task automatic to_mid_tick();
    longint limit = cycle + 64;
    while (cycle < limit && !(model.state == ALIGN_RUN && model.r_cur >= 0
                              && cycle - model.r_cur == 6))
      step();
  endtask

  // reset with the lanes running, so the block leaves reset in the middle of frames
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    ctrl_rx_realign = 1'b0;
    pulses.delete();
    pending.delete();
    exp_row_valid = 1'b0;
    exp_rec_valid = 1'b0;
    exp_in_sync = '0;
    exp_state_mask = 1 << ALIGN_IDLE;
    repeat (cycles) begin
      for (int k = 0; k < NUM_LANES; k++) begin
        pin_t pin = tx[k].next_pin();
        rx_valid[k] = pin.valid;
        rx_data[k] = pin.data;
        rx_sideband[k] = pin.sideband;
      end
      cycle++;
      @(negedge clk);
    end
    model.reset(cycle);
    for (int k = 0; k < NUM_LANES; k++) exp_known[k] = 1'b0;
    rst_n = 1'b1;
  endtask

  // new transmitters with the given skews; tick numbers start at a random place
  task automatic start_lanes(int skews[NUM_LANES], logic [TICK_W-1:0] first_tick);
    for (int k = 0; k < NUM_LANES; k++) begin
      tx[k] = new(k, first_tick, skews[k]);
      frame_end_cycle[k].delete();
    end
  endtask

  function automatic int future_frame();
    int frame = 0;
    for (int k = 0; k < NUM_LANES; k++) if (tx[k].frame_index > frame) frame = tx[k].frame_index;
    return frame + 1;
  endfunction

  function automatic void set_mods(int lane, int frame, frame_mods_t mods);
    tx[lane].mods[frame] = mods;
  endfunction

  function automatic int read_point_lane();
    for (int k = 0; k < NUM_LANES; k++) if (model.in_sync[k] && model.delay[k] == 1) return k;
    return -1;
  endfunction

  function automatic void expect_at_least(string what, int seen, int wanted);
    if (seen < wanted)
      fail($sformatf(
           "scenario did not happen: %s %0d times, wanted at least %0d", what, seen, wanted));
  endfunction

  task automatic finish_test();
    run(EVENT_LAG + 24);
    match_events(1'b1);
    if (records_checked == 0) fail("no tick record was checked");
    $display("%0d records and %0d rows checked, %0d errors", records_checked, rows_checked, errors);
    $display("model: %0d ticks, %0d slips, %0d CRC, %0d framing, %0d adoptions, %0d stretches",
             model.n_ticks, model.n_slip, model.n_crc, model.n_framing, model.n_adopt,
             model.n_stretch);
    $display("model: %0d skew errors, %0d waits, %0d rejoins, %0d skips, %0d restarts",
             model.n_skew, model.n_wait, model.n_rejoin, model.n_move, model.n_restart);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  `include "wv_rx_tests.svh"

  initial begin
    string test_name;
    int skews[NUM_LANES];
    rst_n = 1'b0;
    rx_valid = '0;
    rx_data = '0;
    rx_sideband = '0;
    ctrl_rx_lane_en = '1;
    ctrl_rx_realign = 1'b0;
    realign_request = 1'b0;
    cycle = 0;
    errors = 0;
    reported = 0;
    records_checked = 0;
    rows_checked = 0;
    dut_row0 = -1;
    foreach (dut_slips[k]) begin
      dut_slips[k] = 0;
      dut_crcs[k]  = 0;
    end
    exp_row_valid = 1'b0;
    exp_rec_valid = 1'b0;
    exp_in_sync = '0;
    exp_state_mask = 1 << ALIGN_IDLE;
    model = new();
    trace = $test$plusargs("trace");
    model.trace = trace;
    foreach (skews[k]) skews[k] = 0;
    start_lanes(skews, 16'h0100);
    @(negedge clk);
    if (!$value$plusargs("test=%s", test_name)) test_name = "static_skew";
    run_test(test_name);
    finish_test();
  end

endmodule
