module tb;
  import wv_dv_pkg::*;
  import wv_chain_pkg::*;

  parameter int NUM_TREES = 16;
  parameter int TREE_DEPTH = 4;

  logic clk;

  wv_dv_if dv_if (.clk(clk));
  wv_bdt_dv_if classifier_if (.clk(clk));

  wv_chain_dut #(
      .NUM_TREES (NUM_TREES),
      .TREE_DEPTH(TREE_DEPTH)
  ) dut (
      .clk               (clk),
      .rst_n             (dv_if.rst_n),
      .rx_valid          (dv_if.rx_valid),
      .rx_data           (dv_if.rx_data),
      .rx_sideband       (dv_if.rx_sideband),
      .link_valid        (dv_if.tx_valid),
      .link_data         (dv_if.tx_data),
      .link_sideband     (dv_if.tx_sideband),
      .tx_valid          (classifier_if.tx_valid),
      .tx_data           (classifier_if.tx_data),
      .tx_sideband       (classifier_if.tx_sideband),
      .trigger_psel      (dv_if.psel),
      .trigger_penable   (dv_if.penable),
      .trigger_pwrite    (dv_if.pwrite),
      .trigger_paddr     (dv_if.paddr),
      .trigger_pwdata    (dv_if.pwdata),
      .trigger_prdata    (dv_if.prdata),
      .trigger_pready    (dv_if.pready),
      .trigger_pslverr   (dv_if.pslverr),
      .classifier_psel   (classifier_if.psel),
      .classifier_penable(classifier_if.penable),
      .classifier_pwrite (classifier_if.pwrite),
      .classifier_paddr  (classifier_if.paddr),
      .classifier_pwdata (classifier_if.pwdata),
      .classifier_prdata (classifier_if.prdata),
      .classifier_pready (classifier_if.pready),
      .classifier_pslverr(classifier_if.pslverr)
  );

  // the classifier's rx lane is the trigger processor's tx lane
  assign classifier_if.rst_n = dv_if.rst_n;
  assign classifier_if.rx_valid = dv_if.tx_valid;
  assign classifier_if.rx_data = dv_if.tx_data;
  assign classifier_if.rx_sideband = dv_if.tx_sideband;

  wv_chain_test tests[$];

  // the classifier bench's package keeps its own count
  function automatic int unsigned checks();
    return wv_dv_pkg::check_count + wv_bdt_dv_pkg::check_count;
  endfunction

  function automatic int unsigned errors();
    return wv_dv_pkg::error_count + wv_bdt_dv_pkg::error_count;
  endfunction
  wv_chain_env env;
  longint test_max_cycles = 0;

  `include "wv_chain_test_list.svh"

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
    classifier_if.psel = 1'b0;
    classifier_if.penable = 1'b0;
    classifier_if.pwrite = 1'b0;
    classifier_if.paddr = '0;
    classifier_if.pwdata = '0;
  end

  // watchdog
  initial begin
    longint max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 100000;
    wait (dv_if.cycle >= ((test_max_cycles > max_cycles) ? test_max_cycles : max_cycles));
    if (test_max_cycles > max_cycles) max_cycles = test_max_cycles;
    check(0, $sformatf("watchdog: test still running after %0d cycles", max_cycles));
    $display("checks %0d, errors %0d", checks(), errors());
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    string test_name;
    string header_path;
    longint seed;
    wv_chain_test chosen;
    wv_env trigger;
    @(negedge clk);
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    if (!$value$plusargs("wv_regs=%s", header_path)) header_path = "sw/wv_regs.h";
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    trigger = new(dv_if, 1'b1, 1'b1, 64'(seed));
    void'(trigger.header.load(header_path));
    env = new(trigger, classifier_if, NUM_TREES, TREE_DEPTH, 64'(seed));
    foreach (tests[i]) if (tests[i].name == test_name) chosen = tests[i];
    note($sformatf(
         "test %s, seed %0d, NUM_TREES %0d, TREE_DEPTH %0d", test_name, seed, NUM_TREES, TREE_DEPTH
         ));
    if (chosen == null) begin
      check(0, $sformatf("no test named '%s'", test_name));
    end else begin
      test_max_cycles = chosen.max_cycles;
      trigger.apb.park();
      fork
        trigger.run();
        env.run();
      join_none
      trigger.reset_dut(4);
      env.model.reset(trigger.reset_release + 2);
      chosen.env = env;
      chosen.body();
      env.finish();
    end
    $display("checks %0d, errors %0d, trigger processor frames %0d, classifier frames %0d",
             checks(), errors(), env.trigger.model.frames_checked, env.model.frames_checked);
    $display("classifier frames against the reference model %0d, forwarded fields checked in %0d",
             env.tx_checker.frames_checked, env.forwarded_checked);
    if (errors() == 0 && checks() > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
