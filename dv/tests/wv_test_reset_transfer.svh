// rst_n asserted in the setup, access or wait cycle of a threshold or staging write, with the
// requester dropping the transfer or holding it through reset
class wv_test_reset_transfer extends wv_test;

  localparam int IN_SETUP = 0;
  localparam int IN_ACCESS = 1;
  localparam int IN_WAIT = 2;
  localparam int WAIT_CYCLES = 2;
  localparam int TRAFFIC_TICKS = 8;

  bit [15:0] next_tick;

  function new();
    super.new("reset_transfer");
    next_tick = 16'h3000;
  endfunction

  static function string phase_name(int phase);
    case (phase)
      IN_SETUP:  return "setup";
      IN_ACCESS: return "access";
      default:   return "wait";
    endcase
  endfunction

  function int unsigned reset_value(string name);
    case (name)
      "JET_THR": return JET_THR_RESET;
      "EG_THR":  return EG_THR_RESET;
      "ISO_THR": return ISO_THR_RESET;
      "HT_THR":  return HT_THR_RESET;
      default:   return 0;
    endcase
  endfunction

  task run_traffic();
    env.start_traffic(next_tick);
    next_tick += 16'h0100;
    env.wait_cycles(WORDS * TRAFFIC_TICKS);
  endtask

  task drive_setup(bit [15:0] addr, bit [31:0] data);
    env.vif.psel = 1;
    env.vif.penable = 0;
    env.vif.pwrite = 1;
    env.vif.paddr = addr;
    env.vif.pwdata = data;
  endtask

  // pready stays low from the cycle after rst_n falls until the block has left reset
  task watch_reset(int cycles);
    @(negedge env.vif.clk);
    repeat (cycles + 1) begin
      @(negedge env.vif.clk);
      check(env.vif.pready === 1'b0, $sformatf(
            "pready %b in cycle %0d, in reset", env.vif.pready, env.now()));
    end
  endtask

  // a write cut by reset in the given phase; a held transfer must complete in the second cycle
  // after the block has left reset, and a dropped one must leave no trace
  task interrupted(string name, int first, int second, bit [31:0] data, int phase, bit hold);
    bit [15:0] addr = env.address(name, first, second);
    int cycles = env.rng.range(1, 5);
    string what = $sformatf(
        "%s write %s in its %s cycle, reset for %0d cycles",
        name,
        hold ? string'("held") : string'("dropped"),
        phase_name(
            phase
        ),
        cycles
    );
    note(what);
    if (phase != IN_SETUP) begin
      drive_setup(addr, data);
      if (phase == IN_WAIT) begin
        @(negedge env.vif.clk);
        env.vif.penable = 1;
        repeat (WAIT_CYCLES) begin
          check(env.vif.pready === 1'b0, $sformatf(
                "%s: pready %b in cycle %0d, the write should wait for the commit",
                what,
                env.vif.pready,
                env.now()
                ));
          @(negedge env.vif.clk);
        end
      end
    end
    fork
      env.reset_dut(cycles);
      watch_reset(cycles);
      begin
        @(negedge env.vif.clk);
        if (phase == IN_SETUP) drive_setup(addr, data);
        else env.vif.penable = 1;
        @(negedge env.vif.clk);
        if (hold) env.vif.penable = 1;
        else env.apb.park();
      end
    join
    check(env.now() == env.reset_release + 2, $sformatf(
          "%s: reset released in cycle %0d, now %0d", what, env.reset_release, env.now()));
    if (!hold) return;

    // the first cycle after reset is the setup cycle of the held transfer
    check(env.vif.pready === 1'b0, $sformatf(
          "%s: pready %b in the first cycle after reset", what, env.vif.pready));
    @(negedge env.vif.clk);
    check(env.vif.pready === 1'b1 && env.vif.pslverr === 1'b0, $sformatf(
          "%s: pready %b, pslverr %b in the second cycle after reset",
          what,
          env.vif.pready,
          env.vif.pslverr
          ));
    if (env.vif.pready === 1'b1) env.model.write_effect(addr, data, env.now());
    @(negedge env.vif.clk);
    env.apb.park();
  endtask

  task read_in_first_cycle(string name, int first, int second, bit [31:0] expected, string what);
    wv_apb_result_t result;
    bit [31:0] value;
    env.apb.read(env.address(name, first, second), value, result);
    check(
        result.setup == env.reset_release + 2 && result.waits == 0 && !result.slverr &&
              value == expected,
        $sformatf(
        "%s: read of %s in the first cycle after reset: setup %0d, %0d waits, pslverr %0d, %08h, expected %08h",
        what,
        name,
        result.setup,
        result.waits,
        result.slverr,
        value,
        expected
        ));
  endtask

  task expect_read(string name, int first, int second, bit [31:0] expected, string what);
    bit [31:0] value;
    env.read_reg(name, value, first, second);
    check(value == expected, $sformatf(
          "%s: %s reads %08h, expected %08h", what, name, value, expected));
  endtask

  task threshold_case(string name, int phase, bit hold);
    bit [31:0] data;
    bit [31:0] masked;
    string what = $sformatf("%s write cut in its %s cycle", name, phase_name(phase));
    do data = 32'(env.rng.range(1, 4000)); while (data == reset_value(name));
    masked = env.model.masked_threshold(env.address(name), data);
    run_traffic();
    interrupted(name, -1, -1, data, phase, hold);
    if (hold) expect_read(name, -1, -1, masked, {what, " and held"});
    else read_in_first_cycle(name, -1, -1, reset_value(name), {what, " and dropped"});
  endtask

  // the staging copy has no reset value, so a dropped write is followed by one in the first cycle
  task staging_case(string name, int phase, bit hold, wv_coef_set set);
    int row = env.rng.below(ROWS);
    int col = env.rng.below(COLS);
    bit [31:0] data;
    bit [31:0] masked;
    wv_apb_result_t result;
    string what = $sformatf(
        "%s[%0d][%0d] write cut in its %s cycle", name, row, col, phase_name(phase)
    );
    set.fill_random(env.rng);
    case (name)
      "COEF_A": data = set.word_a(row, col);
      "COEF_B": data = set.word_b(row, col);
      default:  data = set.word_pedestal(row, col);
    endcase
    masked = data;
    if (phase == IN_WAIT) begin
      wv_stim stim = new();
      bit [31:0] status;
      run_traffic();
      env.write_coefficients(set);
      env.queue(stim);
      env.wait_sent(stim);
      for (int waited = 0; stim.slot.index < 0 && waited < 8 * WORDS; waited++) env.wait_cycles(1);
      check(stim.slot.index >= 0, $sformatf("%s: tick %04h was never read", what, stim.slot.tick));
      env.wait_until(stim.slot.t_cycle + 4);
      env.commit(result);
      env.read_reg("STATUS", status);
      check(status[24], $sformatf("%s: no commit pending", what));
    end else begin
      run_traffic();
    end
    interrupted(name, row, col, data, phase, hold);
    if (!hold) begin
      data = data ^ 32'h0000_0055;
      env.apb.write(env.address(name, row, col), data, result);
      check(result.setup == env.reset_release + 2 && result.waits == 0 && !result.slverr, $sformatf(
            "%s: staging write in the first cycle after reset: setup %0d, %0d waits, pslverr %0d",
            what,
            result.setup,
            result.waits,
            result.slverr
            ));
      masked = data;
    end
    expect_read(name, row, col, masked, what);

    // no commit survives reset: epoch, pending and configured are zero
    if (phase == IN_WAIT) begin
      bit [31:0] status;
      env.read_reg("STATUS", status);
      check(status[25:16] == '0, $sformatf("%s: STATUS %08h after reset", what, status));
    end
  endtask

  virtual task body();
    wv_coef_set set = new();
    int frames;

    threshold_case("JET_THR", IN_SETUP, 0);
    threshold_case("EG_THR", IN_ACCESS, 0);
    threshold_case("HT_THR", IN_ACCESS, 1);
    threshold_case("ISO_THR", IN_SETUP, 1);
    staging_case("COEF_A", IN_SETUP, 1, set);
    staging_case("COEF_B", IN_ACCESS, 0, set);
    staging_case("PEDESTAL", IN_ACCESS, 1, set);
    staging_case("PEDESTAL", IN_WAIT, 1, set);

    // traffic after the last reset, where start-up takes up to seven ticks
    frames = env.model.frames_checked;
    run_traffic();
    env.wait_cycles(WORDS * TRAFFIC_TICKS);
    check(env.model.frames_checked >= frames + TRAFFIC_TICKS, $sformatf(
          "%0d frames in %0d ticks after the last reset",
          env.model.frames_checked - frames,
          2 * TRAFFIC_TICKS
          ));
    env.check_counters();
  endtask
endclass

initial begin
  static wv_test_reset_transfer test = new();
  tests.push_back(test);
end
