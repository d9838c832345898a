module tb;
  import wv_dv_pkg::*;
  import wv_pf_chain_pkg::*;
  import wv_pf_chain_bdt_pkg::*;

  parameter int TRACK_WAIT = 8;
  parameter int NUM_TREES = 16;
  parameter int TREE_DEPTH = 4;

  logic clk;

  wv_dv_if dv_if (.clk(clk));
  wv_bdt_dv_if classifier_if (.clk(clk));
  wv_pf_dv_if pf_if (.clk(clk));

  wv_top u_trigger (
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

  wv_bdt_top #(
      .NUM_TREES (NUM_TREES),
      .TREE_DEPTH(TREE_DEPTH)
  ) u_classifier (
      .clk        (clk),
      .rst_n      (classifier_if.rst_n),
      .rx_valid   (classifier_if.rx_valid),
      .rx_data    (classifier_if.rx_data),
      .rx_sideband(classifier_if.rx_sideband),
      .tx_valid   (classifier_if.tx_valid),
      .tx_data    (classifier_if.tx_data),
      .tx_sideband(classifier_if.tx_sideband),
      .psel       (classifier_if.psel),
      .penable    (classifier_if.penable),
      .pwrite     (classifier_if.pwrite),
      .paddr      (classifier_if.paddr),
      .pwdata     (classifier_if.pwdata),
      .prdata     (classifier_if.prdata),
      .pready     (classifier_if.pready),
      .pslverr    (classifier_if.pslverr)
  );

  wv_pf_top #(
      .TRACK_WAIT(TRACK_WAIT)
  ) dut (
      .clk              (clk),
      .rst_n            (pf_if.rst_n),
      .calo_rx_valid    (pf_if.calo_rx_valid),
      .calo_rx_data     (pf_if.calo_rx_data),
      .calo_rx_sideband (pf_if.calo_rx_sideband),
      .track_rx_valid   (pf_if.track_rx_valid),
      .track_rx_data    (pf_if.track_rx_data),
      .track_rx_sideband(pf_if.track_rx_sideband),
      .tx_valid         (pf_if.tx_valid),
      .tx_data          (pf_if.tx_data),
      .tx_sideband      (pf_if.tx_sideband),
      .psel             (pf_if.psel),
      .penable          (pf_if.penable),
      .pwrite           (pf_if.pwrite),
      .paddr            (pf_if.paddr),
      .pwdata           (pf_if.pwdata),
      .prdata           (pf_if.prdata),
      .pready           (pf_if.pready),
      .pslverr          (pf_if.pslverr)
  );

  // the classifier's rx lane is driven by the link model, and its tx lane is the correlator's
  // calo lane
  assign classifier_if.rst_n = dv_if.rst_n;
  assign pf_if.rst_n = dv_if.rst_n;
  assign pf_if.calo_rx_valid = classifier_if.tx_valid;
  assign pf_if.calo_rx_data = classifier_if.tx_data;
  assign pf_if.calo_rx_sideband = classifier_if.tx_sideband;

  wv_pf_chain_bdt_test tests[$];
  wv_pf_chain_env env;
  wv_pf_classifier_side classifier;
  wv_pf_link_fault link;
  longint test_max_cycles = 0;

  // the classifier's and the correlator's bench packages keep their own counts
  function automatic int unsigned checks();
    return wv_dv_pkg::check_count + wv_bdt_dv_pkg::check_count + wv_pf_dv_pkg::check_count;
  endfunction

  function automatic int unsigned errors();
    return wv_dv_pkg::error_count + wv_bdt_dv_pkg::error_count + wv_pf_dv_pkg::error_count;
  endfunction

  `include "wv_pf_chain_bdt_test_list.svh"

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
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
    classifier_if.rx_valid = 1'b0;
    classifier_if.rx_data = '0;
    classifier_if.rx_sideband = '0;
    classifier_if.psel = 1'b0;
    classifier_if.penable = 1'b0;
    classifier_if.pwrite = 1'b0;
    classifier_if.paddr = '0;
    classifier_if.pwdata = '0;
    pf_if.track_rx_valid = 1'b0;
    pf_if.track_rx_data = '0;
    pf_if.track_rx_sideband = '0;
    pf_if.psel = 1'b0;
    pf_if.penable = 1'b0;
    pf_if.pwrite = 1'b0;
    pf_if.paddr = '0;
    pf_if.pwdata = '0;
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

  // at the falling edge the link, the classifier's side and the correlator's inputs in that
  // order, and the correlator's outputs 3 units later, because its pready may follow penable
  // within the cycle
  task automatic run_sides();
    forever begin
      longint cycle;
      @(negedge clk);
      cycle = pf_if.cycle;
      link.drive(cycle);
      classifier.step(cycle, env.normal(cycle), env.normal_from());
      env.drive(cycle);
      #3;
      env.sample(cycle);
    end
  endtask

  initial begin
    string test_name;
    string header_path;
    longint seed;
    wv_pf_chain_bdt_test chosen;
    wv_env trigger;
    @(negedge clk);
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    if (!$value$plusargs("wv_regs=%s", header_path)) header_path = "sw/wv_regs.h";
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    trigger = new(dv_if, 1'b1, 1'b1, seed);
    void'(trigger.header.load(header_path));
    env = new(trigger, pf_if, TRACK_WAIT, seed);
    env.calo_delay = BDT_DELAY;
    classifier = new(classifier_if, NUM_TREES, TREE_DEPTH, seed);
    link = new(dv_if, classifier_if);
    foreach (tests[i]) if (tests[i].name == test_name) chosen = tests[i];
    note($sformatf(
         "test %s, seed %0d, TRACK_WAIT %0d, NUM_TREES %0d, TREE_DEPTH %0d",
         test_name,
         seed,
         TRACK_WAIT,
         NUM_TREES,
         TREE_DEPTH
         ));
    if (chosen == null) begin
      check(0, $sformatf("no test named '%s'", test_name));
    end else begin
      test_max_cycles = chosen.max_cycles;
      trigger.apb.park();
      fork
        trigger.run();
        run_sides();
      join_none
      trigger.reset_dut(4);
      chosen.env = env;
      chosen.classifier = classifier;
      chosen.link = link;
      chosen.body();
    end
    $display("checks %0d, errors %0d, trigger processor frames %0d, correlator frames %0d",
             checks(), errors(), env.trigger.model.frames_checked, env.out_frames);
    $display(
        "classifier frames against its reference model %0d, correlator frames against the reference model %0d",
        classifier.tx_checker.frames_checked, env.reference.frames_checked());
    if (errors() == 0 && checks() > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
