// APB transfers of every kind at random moments under full traffic, with idle cycles between them
class wv_test_apb_storm extends wv_test;

  localparam int OPERATIONS = 260;

  string thresholds[$] = '{"JET_THR", "EG_THR", "EM_CUT", "ISO_THR", "HT_THR"};
  string lane_counters[$] = '{"CRC_ERR", "FRAMING_ERR", "SLIP", "SKEW_ERR"};
  bit [15:0] unmapped[$] = '{
      16'h0014,
      16'h001C,
      16'h0034,
      16'h003C,
      16'h004C,
      16'h0054,
      16'h00FC,
      16'h0180,
      16'h0FFC,
      16'h100C,
      16'h1FFC,
      16'h200C,
      16'h27FC,
      16'h2800,
      16'h8000,
      16'hFFFC
  };
  bit [31:0] spy_control;
  int counts[string];

  function new();
    super.new("apb_storm");
    max_cycles = 200000;
  endfunction

  function bit [7:0] enables();
    return env.model.lane_enable_at(64'h7FFF_FFFF_FFFF_FFFF);
  endfunction

  function void count(string kind);
    if (!counts.exists(kind)) counts[kind] = 0;
    counts[kind]++;
  endfunction

  // aligner state and in-sync mask, judged once the model has made the decision of the tick
  task check_sync(bit [31:0] value, longint setup);
    bit [1:0] state;
    bit [7:0] in_sync;
    env.wait_cycles(WORDS + 4);
    if (!env.align.status_at(setup, state, in_sync)) return;
    count("in-sync checked");
    check(value[1:0] == state && value[15:8] == in_sync, $sformatf(
          "STATUS %08h in cycle %0d: expected state %0d, in sync %08b", value, setup, state, in_sync
          ));
  endtask

  // fields of STATUS that the model knows at the setup cycle
  task read_status();
    wv_apb_result_t result;
    bit [31:0] value;
    bit known;
    bit pending;
    int epoch;
    env.apb.read(env.address("STATUS"), value, result);
    check_sync(value, result.setup);
    pending = env.model.pending_at(result.setup, known);
    epoch   = env.model.epoch_at(result.setup - 1);
    if (!known || epoch == UNKNOWN) return;
    count("status checked");
    check(value[24] == pending && value[23:16] == 8'(epoch) && value[25] == (epoch > 0), $sformatf(
          "STATUS %08h in cycle %0d: expected epoch %0d, pending %0d",
          value,
          result.setup,
          epoch,
          pending
          ));
  endtask

  task staging_write();
    wv_apb_result_t result;
    int row = env.rng.range(0, ROWS - 1);
    int col = env.rng.range(0, COLS - 1);
    string name;
    case (env.rng.below(
        3
    ))
      0: name = "COEF_A";
      1: name = "COEF_B";
      default: name = "PEDESTAL";
    endcase
    env.apb.write(env.address(name, row, col), 32'(env.rng.next64()), result);
  endtask

  task spy_access();
    wv_apb_result_t result;
    bit [31:0] value;
    case (env.rng.below(
        4
    ))
      0: begin
        spy_control = {23'h0, 1'b1, 1'b0, 3'(env.rng.below(8)), 4'(env.rng.below(16))};
        env.apb.write(env.address("SPY_CTRL"), spy_control, result);
        if (!result.slverr) spy_control[8] = 1'b0;
        count("spy arm");
      end
      1: begin
        spy_control = {23'h0, 1'b0, 1'b0, 3'(env.rng.below(8)), 4'(env.rng.below(16))};
        env.apb.write(env.address("SPY_CTRL"), spy_control, result);
        count("spy write");
      end
      2: begin
        env.apb.read(env.address("SPY_CTRL"), value, result);
        if (env.spy_enable) begin
          check(value[15:0] == spy_control[15:0] && value[31:18] == '0 && !(value[16] && value[17]),
                $sformatf("SPY_CTRL %08h, last written %08h", value, spy_control));
        end
        count("spy control read");
      end
      default: begin
        string names[$] = '{"SPY_LO", "SPY_HI", "SPY_SB"};
        env.apb.read(env.address(names[env.rng.below(3)], env.rng.below(128)), value, result);
        count("spy window read");
      end
    endcase
  endtask

  // one lane off for a while, or two, rarely every lane
  task lane_enables();
    bit [7:0] mask = 8'hFF;
    if (enables() != 8'hFF) begin
      mask = 8'hFF;
    end else begin
      int roll = env.rng.below(10);
      mask[env.rng.below(8)] = 1'b0;
      if (roll >= 6) mask[env.rng.below(8)] = 1'b0;
      if (roll == 9) mask = 8'h00;
    end
    env.write_reg("CTRL", {24'h0, mask});
    count("lane enables");
  endtask

  task operation();
    wv_apb_result_t result;
    bit [31:0] value;
    int roll = env.rng.below(100);
    if (roll < 20) begin
      staging_write();
      count("staging write");
    end else if (roll < 28) begin
      env.apb.read(
          env.address(
          env.rng.chance(50) ? "COEF_A" : "PEDESTAL", env.rng.below(ROWS), env.rng.below(COLS)),
          value, result);
      count("staging read");
    end else if (roll < 36) begin
      env.commit(result);
      count("commit");
    end else if (roll < 46) begin
      string name = thresholds[env.rng.below(thresholds.size())];
      bit [31:0] data = env.rng.chance(50) ? 32'(env.rng.range(0, 20000)) : 32'(env.rng.next64());
      env.write_reg(name, data);
      count("threshold write");
    end else if (roll < 52) begin
      env.read_reg(thresholds[env.rng.below(thresholds.size())], value);
      count("threshold read");
    end else if (roll < 60) begin
      // the model picks the setup cycle of a counter read, so no idle cycles go before it
      env.apb.idle_before = 0;
      if (env.rng.chance(30))
        env.check_counter(env.rng.chance(50) ? "FRAMES_SENT" : "STRETCHES", -1);
      else env.check_counter(lane_counters[env.rng.below(4)], env.rng.below(LANES));
      count("counter read");
    end else if (roll < 64) begin
      env.write_reg("CTRL", {21'h0, 1'b1, 2'b00, enables()});
      count("counter clear");
    end else if (roll < 72) begin
      spy_access();
    end else if (roll < 77) begin
      lane_enables();
    end else if (roll < 81) begin
      env.write_reg("TX_LANE_ID", 32'(env.rng.next64()));
      count("lane ID write");
    end else if (roll < 88) begin
      read_status();
      count("status read");
    end else if (roll < 93) begin
      bit [15:0] addr = unmapped[env.rng.below(unmapped.size())];
      if (env.rng.chance(30))
        addr = env.rng.chance(
            50
        ) ? 16'h0008 + 16'(env.rng.range(
            1, 3
        )) : 16'h0020 + 16'(env.rng.range(
            1, 3
        ));
      if (env.rng.chance(50)) env.apb.write(addr, 32'(env.rng.next64()), result);
      else env.apb.read(addr, value, result);
      count("unmapped");
    end else if (roll < 94) begin
      env.write_reg("CTRL", {23'h0, 1'b1, enables()});
      count("realign");
    end else if (roll < 96) begin
      // REALIGN, COMMIT and COUNT_CLEAR together, in any mix, in one write
      env.write_reg("CTRL", {21'h0, 3'(env.rng.range(1, 7)), enables()});
      count("control mix");
    end else begin
      string names[$] = '{"ID", "BUILD", "CTRL", "TX_LANE_ID"};
      env.read_reg(names[env.rng.below(names.size())], value);
      count("read only");
    end
  endtask

  virtual task body();
    wv_coef_set set = new();
    string report = "";
    spy_control = '0;

    // static skews within the deskew window
    begin
      int low = env.rng.range(0, 3);
      foreach (env.skew[k]) env.skew[k] = low + env.rng.range(0, 8);
      env.skew[env.rng.below(8)] = low;
    end
    set.fill_physical(env.rng);
    env.configure(set);
    env.write_reg("JET_THR", 300);
    env.write_reg("EG_THR", 200);
    env.fill = env.FILL_SPARSE;
    env.start_traffic(16'(env.rng.below(65536)));
    env.wait_cycles(16 * 6);

    for (int i = 0; i < OPERATIONS; i++) begin
      env.apb.idle_before = env.rng.chance(40) ? env.rng.range(1, 4) : 0;
      if (env.rng.chance(30)) env.wait_cycles(env.rng.range(0, 24));
      if (env.rng.chance(10)) env.fill = env.rng.chance(50) ? env.FILL_RANDOM : env.FILL_SPARSE;
      operation();
    end
    env.apb.idle_before = 0;

    // every lane back, then the counters once the lanes have rejoined
    if (enables() != 8'hFF) env.write_reg("CTRL", {24'h0, 8'hFF});
    env.wait_cycles(16 * 24);
    env.check_counters();
    foreach (counts[kind]) report = {report, $sformatf(", %s %0d", kind, counts[kind])};
    note({"apb_storm: operations", report});
  endtask

endclass

initial begin
  static wv_test_apb_storm test = new();
  tests.push_back(test);
end
