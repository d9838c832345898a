// rst_n at random cycles under traffic, with a transfer, a commit or a capture in flight
class wv_test_reset_random extends wv_test;

  localparam int RESETS = 10;

  wv_coef_set set;

  function new();
    super.new("reset_random");
    max_cycles = 200000;
  endfunction

  function bit [7:0] enables();
    return env.model.lane_enable_at(64'h7FFF_FFFF_FFFF_FFFF);
  endfunction

  // one transfer whose access may meet the reset; its response is checked here
  task transfer(int kind, output wv_apb_result_t result, output bit [15:0] addr, output bit write);
    bit [31:0] data;
    write = 1;
    case (kind)
      0: begin
        addr = env.address("CTRL");
        data = {21'h0, 1'b0, 1'b1, 1'b0, enables()};
      end
      1: begin
        addr = env.address("COEF_A", env.rng.below(ROWS), env.rng.below(COLS));
        data = 32'(env.rng.next64());
      end
      2: begin
        addr = env.address("JET_THR");
        data = 32'(env.rng.range(0, 5000));
      end
      3: begin
        addr = env.address("CTRL");
        data = {21'h0, 1'b1, 2'b00, enables()};
      end
      4: begin
        addr = env.address("TX_LANE_ID");
        data = 32'(env.rng.below(16));
      end
      default: begin
        addr  = env.address("STATUS");
        write = 0;
      end
    endcase
    env.apb.transfer(write, addr, data, result);
  endtask

  // tx_valid and pready stay low while rst_n is low and until the block has left reset
  task watch_reset(longint asserted, int cycles);
    env.wait_until(asserted + 1);
    while (env.now() <= asserted + cycles + 1) begin
      check(
          env.vif.tx_valid === 1'b0 && env.vif.pready === 1'b0, $sformatf(
          "cycle %0d, in reset: tx_valid %b, pready %b", env.now(), env.vif.tx_valid, env.vif.pready
          ));
      env.wait_cycles(1);
    end
  endtask

  // registers at their reset values, apart from a write held through the reset
  task check_after_reset(bit held_write, bit [15:0] held_addr);
    bit [31:0] value;
    string names[$] = '{
        "ID",
        "BUILD",
        "CTRL",
        "TX_LANE_ID",
        "JET_THR",
        "EG_THR",
        "EM_CUT",
        "ISO_THR",
        "HT_THR"
    };
    foreach (names[i]) env.read_reg(names[i], value);
    env.read_reg("STATUS", value);
    if (!(held_write && held_addr == env.address("CTRL")))
      check(value[25:16] == '0, $sformatf("STATUS %08h after reset, epoch or commit left", value));
    if (env.spy_enable) begin
      env.read_reg("SPY_CTRL", value);
      check(value == '0, $sformatf("SPY_CTRL %08h after reset", value));
    end
    env.check_counters();
  endtask

  task one_reset(int index);
    wv_apb_result_t result;
    wv_apb_result_t first;
    bit [15:0] addr;
    bit write;
    int kind = env.rng.chance(50) ? env.rng.below(2) : env.rng.below(6);
    int cycles = env.rng.range(1, 6);
    int lead = env.rng.range(0, 2);
    int delay = env.rng.range(0, 3);
    bit pending_first = env.rng.chance(60);
    longint asserted;
    bit held;

    // a commit in run waits for its tick, so a transfer behind it waits too
    if (pending_first) env.commit(first);
    if (env.spy_enable && env.rng.chance(30))
      env.write_reg("SPY_CTRL", {23'h0, 1'b1, 1'b0, 3'(env.rng.below(8)), 4'(env.rng.below(10))});
    env.apb.check_responses = 0;
    asserted = env.now() + delay + 1;
    fork
      begin
        env.wait_cycles(lead);
        transfer(kind, result, addr, write);
      end
      begin
        env.wait_cycles(delay);
        env.reset_dut(cycles);
      end
      watch_reset(asserted, cycles);
    join
    env.apb.check_responses = 1;
    note($sformatf(
         "reset %0d: %0d cycles from cycle %0d, transfer %0d set up in %0d, done in %0d",
         index,
         cycles,
         asserted,
         kind,
         result.setup,
         result.done
         ));

    // a transfer still open at the release completes in the second cycle after it
    held = result.done > env.reset_release;
    if (held) begin
      check(result.done == env.reset_release + 3 && !result.slverr, $sformatf(
            "transfer held through reset (released in %0d): done in %0d, pslverr %0d",
            env.reset_release,
            result.done,
            result.slverr
            ));
      if (!write && addr == env.address("STATUS"))
        check(result.rdata == '0, $sformatf("STATUS %08h held through reset", result.rdata));
    end
    check_after_reset(held && write, addr);

    // the staging copy is unknown after reset, so the whole set is written before any commit
    env.configure(set);
    env.fill = env.rng.chance(50) ? env.FILL_RANDOM : env.FILL_SPARSE;
    env.start_traffic(16'(env.rng.below(65536)));
    env.wait_cycles(16 * env.rng.range(7, 10) + env.rng.below(16));
  endtask

  virtual task body();
    set = new();
    set.fill_physical(env.rng);
    env.configure(set);
    env.write_reg("JET_THR", 300);
    env.start_traffic(16'h4400);
    env.wait_cycles(16 * 6 + env.rng.below(16));
    for (int i = 0; i < RESETS; i++) one_reset(i);
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_reset_random test = new();
  tests.push_back(test);
end
