module tb;
  import wv_dv_pkg::*;

  parameter bit EG_EN = 1'b1;
  parameter bit SPY_EN = 1'b1;

  logic clk;

  wv_dv_if dv_if (.clk(clk));

  wv_top #(
      .EG_EN (EG_EN),
      .SPY_EN(SPY_EN)
  ) dut (
      .clk        (clk),
      .rst_n      (dv_if.rst_n),
      .rx_valid   (dv_if.rx_valid),
      .rx_data    (dv_if.rx_data),
      .rx_sideband(dv_if.rx_sideband),
      .tx_valid   (dv_if.tx_valid),
      .tx_data    (dv_if.tx_data),
      .tx_sideband(dv_if.tx_sideband),
      .psel       (dv_if.psel),
      .penable    (dv_if.penable),
      .pwrite     (dv_if.pwrite),
      .paddr      (dv_if.paddr),
      .pwdata     (dv_if.pwdata),
      .prdata     (dv_if.prdata),
      .pready     (dv_if.pready),
      .pslverr    (dv_if.pslverr)
  );

  wv_test tests[$];
  wv_env  env;
  longint test_max_cycles = 0;

  `include "wv_test_list.svh"

  // reset falls before the first clock edge, so the block sees it asserted
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  initial begin
    dv_if.rst_n = 1'b1;
    #1 dv_if.rst_n = 1'b0;
  end

  initial begin
    dv_if.rx_valid = '0;
    dv_if.rx_data = '0;
    dv_if.rx_sideband = '0;
    dv_if.psel = 1'b0;
    dv_if.penable = 1'b0;
    dv_if.pwrite = 1'b0;
    dv_if.paddr = '0;
    dv_if.pwdata = '0;
  end

  // watchdog
  initial begin
    longint max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    wait (dv_if.cycle >= ((test_max_cycles > max_cycles) ? test_max_cycles : max_cycles));
    if (test_max_cycles > max_cycles) max_cycles = test_max_cycles;
    check(0, $sformatf("watchdog: test still running after %0d cycles", max_cycles));
    $display("checks %0d, errors %0d", check_count, error_count);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string  test_name;
    string  header_path;
    longint seed;
    wv_test chosen;
    @(negedge clk);
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    if (!$value$plusargs("wv_regs=%s", header_path)) header_path = "sw/wv_regs.h";
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    env = new(dv_if, EG_EN, SPY_EN, 64'(seed));
    void'(env.header.load(header_path));
    foreach (tests[i]) if (tests[i].name == test_name) chosen = tests[i];
    note($sformatf("test %s, seed %0d, EG_EN %0d, SPY_EN %0d", test_name, seed, EG_EN, SPY_EN));
    if (chosen == null) begin
      check(0, $sformatf("no test named '%s'", test_name));
    end else begin
      test_max_cycles = chosen.max_cycles;
      env.apb.park();
      fork
        env.run();
      join_none
      env.reset_dut(4);
      chosen.env = env;
      chosen.body();
      env.finish();
    end
    $display("checks %0d, errors %0d, frames %0d", check_count, error_count,
             env.model.frames_checked);
    if (env.model.frames_checked > 0) begin
      $display("latency %0d to %0d cycles, frame period %0d to %0d cycles", env.model.latency_low,
               env.model.latency_high, env.model.period_low, env.model.period_high);
      $display("latency from the last word delivered %0d to %0d cycles, %0d frames late",
               env.model.delivered_low, env.model.delivered_high, env.model.late_frames);
    end
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
