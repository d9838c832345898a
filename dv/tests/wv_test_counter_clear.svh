class wv_test_counter_clear extends wv_test;

  localparam int LANE = 2;
  localparam int FIRST_OFFSET = -4;
  localparam int LAST_OFFSET = 16;

  function new();
    super.new("counter_clear");
  endfunction

  function wv_stim crc_error_stim();
    wv_stim stim = new();
    stim.fault[LANE] = wv_lane_fault::bit_error(env.rng.range(0, 15), env.rng.range(0, 59));
    return stim;
  endfunction

  // a tick with a CRC error on the lane, then a clean one
  task error_tick(output wv_stim stim);
    wv_stim clean = new();
    stim = crc_error_stim();
    env.queue(stim);
    env.queue(clean);
    env.wait_sent(stim);
  endtask

  task read_count(output int unsigned count, output longint setup);
    wv_apb_result_t result;
    bit [31:0] value;
    env.apb.read(env.address("CRC_ERR", LANE), value, result);
    count = value;
    setup = result.setup;
  endtask

  virtual task body();
    wv_coef_set set = new();
    wv_apb_result_t result;
    wv_stim stim;
    int unsigned count_before;
    int unsigned count_after;
    longint setup;
    int first_visible = LAST_OFFSET + 1;
    bit seen_before = 0;
    bit ordered = 1;
    int deltas[$] = '{-2, -1, 0, 1, 2, 0, 0, -3, 3};

    set.identity();
    env.configure(set);
    env.start_traffic(16'h0400);
    env.wait_cycles(16 * 8);

    // find the first read, counted from t_T, that sees the error of tick T
    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
      error_tick(stim);
      read_count(count_before, setup);
      env.wait_until(stim.slot.t_cycle + offset);
      read_count(count_after, setup);
      check(count_after == count_before || count_after == count_before + 1, $sformatf(
            "CRC_ERR[%0d] went from %0d to %0d over one error", LANE, count_before, count_after));
      if (count_after == count_before + 1) begin
        if (offset < first_visible) first_visible = offset;
        seen_before = 1;
      end else if (seen_before) begin
        ordered = 0;
      end
      env.wait_cycles(16);
    end
    check(first_visible <= LAST_OFFSET, $sformatf(
          "CRC_ERR[%0d] never counted between t + %0d and t + %0d", LANE, FIRST_OFFSET, LAST_OFFSET
          ));
    check(first_visible > FIRST_OFFSET, "CRC_ERR counted before its tick was read");
    check(ordered, "CRC_ERR counted the error of a tick at one read offset but not at a later one");
    note($sformatf("the error of tick T is counted at the end of cycle t + %0d", first_visible - 1
         ));

    // a clear at and around the counting cycle: cleared, then counted, so it reads 1
    foreach (deltas[i]) begin
      longint event_cycle;
      int unsigned expected;
      int unsigned count;
      if (first_visible > LAST_OFFSET) break;
      error_tick(stim);
      env.wait_cycles(16);
      error_tick(stim);
      event_cycle = stim.slot.t_cycle + first_visible - 1;
      env.wait_until(event_cycle + deltas[i] - 1);
      env.apb.write(env.address("CTRL"), {21'h0, 1'b1, 2'b00, 8'hFF}, result);
      check(result.done == event_cycle + deltas[i], $sformatf(
            "clear completed in cycle %0d, expected %0d", result.done, event_cycle + deltas[i]));
      env.wait_until(stim.slot.t_cycle + 14);
      read_count(count, setup);
      expected = deltas[i] <= 0 ? 1 : 0;
      check(count == expected, $sformatf(
            "CRC_ERR[%0d] reads %0d after a clear %0d cycles from its error, expected %0d",
            LANE,
            count,
            deltas[i],
            expected
            ));
      env.wait_cycles(16);
    end
  endtask

endclass

initial begin
  static wv_test_counter_clear test = new();
  tests.push_back(test);
end
