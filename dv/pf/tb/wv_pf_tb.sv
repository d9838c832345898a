module tb;
  import wv_pf_dv_pkg::*;

  parameter int TRACK_WAIT = 8;

  logic clk;

  wv_pf_dv_if dv_if (.clk(clk));

  wv_pf_top #(
      .TRACK_WAIT(TRACK_WAIT)
  ) dut (
      .clk              (clk),
      .rst_n            (dv_if.rst_n),
      .calo_rx_valid    (dv_if.calo_rx_valid),
      .calo_rx_data     (dv_if.calo_rx_data),
      .calo_rx_sideband (dv_if.calo_rx_sideband),
      .track_rx_valid   (dv_if.track_rx_valid),
      .track_rx_data    (dv_if.track_rx_data),
      .track_rx_sideband(dv_if.track_rx_sideband),
      .tx_valid         (dv_if.tx_valid),
      .tx_data          (dv_if.tx_data),
      .tx_sideband      (dv_if.tx_sideband),
      .psel             (dv_if.psel),
      .penable          (dv_if.penable),
      .pwrite           (dv_if.pwrite),
      .paddr            (dv_if.paddr),
      .pwdata           (dv_if.pwdata),
      .prdata           (dv_if.prdata),
      .pready           (dv_if.pready),
      .pslverr          (dv_if.pslverr)
  );

  wv_pf_test tests[$];
  wv_pf_env env;
  longint test_max_cycles = 0;

  `include "wv_pf_test_list.svh"

  // the environment drives at the falling edge and samples 3 units later, tests run one unit
  // after the rising edge
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reset falls before the first clock edge, so the block sees it asserted
  initial begin
    dv_if.rst_n = 1'b1;
    #1 dv_if.rst_n = 1'b0;
  end

  initial begin
    dv_if.calo_rx_valid = 1'b0;
    dv_if.calo_rx_data = '0;
    dv_if.calo_rx_sideband = '0;
    dv_if.track_rx_valid = 1'b0;
    dv_if.track_rx_data = '0;
    dv_if.track_rx_sideband = '0;
    dv_if.psel = 1'b0;
    dv_if.penable = 1'b0;
    dv_if.pwrite = 1'b0;
    dv_if.paddr = '0;
    dv_if.pwdata = '0;
  end

  // watchdog
  initial begin
    longint max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    #2;
    if (test_max_cycles > max_cycles) max_cycles = test_max_cycles;
    wait (dv_if.cycle >= max_cycles);
    check(0, $sformatf("watchdog: test still running after %0d cycles", max_cycles));
    $display("checks %0d, errors %0d", check_count, error_count);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string test_name;
    longint seed;
    wv_pf_test chosen;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    foreach (tests[i]) if (tests[i].name == test_name) chosen = tests[i];
    if (chosen != null) test_max_cycles = chosen.max_cycles;
    env = new(dv_if, TRACK_WAIT, seed);
    env.model.verbose = $test$plusargs("pf_verbose");
    note($sformatf("test %s, seed %0d, TRACK_WAIT %0d", test_name, seed, TRACK_WAIT));
    if (chosen == null) begin
      check(0, $sformatf("no test named '%s'", test_name));
    end else begin
      fork
        env.run();
      join_none
      @(posedge clk);
      #1;
      env.start();
      chosen.env = env;
      chosen.body();
      env.finish();
      env.report();
    end
    $display("checks %0d, errors %0d", check_count, error_count);
    if (error_count == 0 && check_count > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
