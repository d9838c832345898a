// threshold, shift and lane ID writes around the cycles in which frames take them
class wv_bdt_test_thresholds extends wv_bdt_directed_test;

  // register writes by access cycle
  longint logged_cycle[$];
  bit [15:0] logged_addr[$];
  bit [31:0] logged_data[$];

  function new();
    super.new("thresholds");
    max_cycles = 100000;
  endfunction

  function bit [31:0] value_after(bit [15:0] addr, longint cycle, bit [31:0] reset_value);
    bit [31:0] value = reset_value;
    foreach (logged_cycle[i]) begin
      if (logged_addr[i] == addr && logged_cycle[i] <= cycle) value = logged_data[i];
    end
    return value;
  endfunction

  task write_logged(longint w, bit [15:0] addr, bit [31:0] data);
    wv_bdt_apb_result_t result;
    write_at(w, addr, data, result);
    logged_cycle.push_back(result.done);
    logged_addr.push_back(addr);
    logged_data.push_back(data);
  endtask

  function bit [31:0] current(bit [15:0] addr, bit [31:0] reset_value);
    return value_after(addr, 64'h7FFF_FFFF_FFFF_FFFF, reset_value);
  endfunction

  // returns the middle frame's word-0 slot
  function longint push_three(bit [3:0] first, bit [3:0] middle, bit [3:0] last);
    longint s;
    env.stim.lane_id = first;
    void'(push_frame_at(lane_free() + 2, env.stim.random_frame()));
    env.stim.lane_id = middle;
    s = push_frame_at(lane_free(), env.stim.random_frame());
    env.stim.lane_id = last;
    void'(push_frame_at(lane_free(), env.stim.random_frame()));
    return s;
  endfunction

  // extremes in the first round, so that every result of the class changes
  function bit [31:0] toggled(bit [15:0] addr, int round);
    bit [31:0] old = current(addr, 0);
    bit [31:0] value;
    if (addr == REG_JET_SHIFT || addr == REG_EG_SHIFT) begin
      if (round == 0) return old == 0 ? 32'd15 : 32'd0;
      do value = env.rng.below(16); while (value == old);
      return value;
    end
    if (round == 0) return old[17] ? 32'h1_FFFF : 32'h2_0000;
    do value = 32'(env.rng.range(-3000, 3000)) & 32'h3_FFFF; while (value == old);
    return value;
  endfunction

  // frames against the register values in force for them
  function void check_frames(output int scored, output int lane_errors);
    scored = 0;
    lane_errors = 0;
    for (int i = 0; i < env.model.finished.size(); i++) begin
      wv_bdt_frame_rec frame = env.model.finished[i];
      bit [3:0] rx_id = 4'(value_after(REG_RX_LANE_ID, frame.s + 4, RX_LANE_ID_RESET));
      bit [3:0] tx_id = 4'(value_after(REG_TX_LANE_ID, frame.c() + 1, TX_LANE_ID_RESET));
      bit [17:0] thr[CLASSES];
      bit [3:0] shift[CLASSES];
      thr[0]   = 18'(value_after(REG_JET_PASS_THR, frame.f + env.depth + 6, 0));
      thr[1]   = 18'(value_after(REG_EG_PASS_THR, frame.f + env.depth + 6, 0));
      shift[0] = 4'(value_after(REG_JET_SHIFT, frame.f + env.depth + 6, 0));
      shift[1] = 4'(value_after(REG_EG_SHIFT, frame.f + env.depth + 6, 0));
      if (!frame.framing_error && !frame.crc_error) begin
        check(frame.lane_id_error == (frame.sideband[4] != rx_id), $sformatf(
              "bench: %s with lane ID %0d, RX_LANE_ID %0d in force",
              frame.describe(),
              frame.sideband[4],
              rx_id
              ));
        lane_errors += frame.lane_id_error;
      end
      check(frame.sent.sideband[4] == tx_id, $sformatf(
            "bench: %s sent with lane ID %0d, TX_LANE_ID %0d in force",
            frame.describe(),
            frame.sent.sideband[4],
            tx_id
            ));
      if (!frame.scored) continue;
      scored++;
      for (int p = 0; p < WORDS; p++) begin
        int c = p / JETS;
        bit [8:0] expected = '0;
        if (candidate_valid(p, frame.data[p][59:0])) begin
          wv_bdt_features_t x = candidate_features(
              p,
              frame.data[p][59:0],
              frame.data[0][54:32],
              frame.data[1][54:32],
              frame.data[2][57:32]
          );
          expected = result_of(frame.forest.score(c, x), thr[c], shift[c]);
        end
        check(frame.results[p] == expected, $sformatf(
              "bench: %s candidate %0d result %03h, expected %03h with threshold %05h and shift %0d",
              frame.describe(),
              p,
              frame.results[p],
              expected,
              thr[c],
              shift[c]
              ));
      end
    end
  endfunction

  virtual task body();
    bit [15:0] scoring[4];
    bit [3:0] rx_id = RX_LANE_ID_RESET;
    int scored;
    int lane_errors;
    scoring = '{REG_JET_PASS_THR, REG_EG_PASS_THR, REG_JET_SHIFT, REG_EG_SHIFT};
    env.configure(env.random_forest());

    // thresholds and shifts
    for (int round = 0; round < 2; round++) begin
      foreach (scoring[r]) begin
        for (int offset = 4; offset <= 8; offset++) begin
          longint f = push_three(rx_id, rx_id, rx_id);
          write_logged(f + env.depth + offset, scoring[r], toggled(scoring[r], round));
        end
      end
    end

    // RX_LANE_ID, middle frame with the new ID or the old one
    for (int old_in_middle = 0; old_in_middle < 2; old_in_middle++) begin
      for (int offset = 1; offset <= 7; offset++) begin
        bit [3:0] next_id = rx_id ^ 4'(env.rng.range(1, 15));
        longint s = push_three(rx_id, old_in_middle ? rx_id : next_id, next_id);
        write_logged(s + offset, REG_RX_LANE_ID, {28'h0, next_id});
        rx_id = next_id;
      end
    end

    // TX_LANE_ID
    for (int offset = -3; offset <= 5; offset++) begin
      longint s = push_three(rx_id, rx_id, rx_id);
      bit [3:0] next_id = 4'(current(REG_TX_LANE_ID, TX_LANE_ID_RESET)) ^ 4'(env.rng.range(1, 15));
      write_logged(s + WORDS - 1 + offset, REG_TX_LANE_ID, {28'h0, next_id});
    end

    env.drain();
    env.check_counters();
    check_frames(scored, lane_errors);
    check(scored >= 100 && lane_errors >= 7, $sformatf(
          "thresholds: %0d frames scored and %0d lane-ID errors, expected 100 and 7",
          scored,
          lane_errors
          ));
  endtask

endclass

initial begin
  static wv_bdt_test_thresholds test = new();
  tests.push_back(test);
end
