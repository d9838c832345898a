module tb;

  localparam int unsigned CHAINS = 5;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic clk;
  logic [CHAINS-1:0] done;
  int unsigned errors[CHAINS];
  int unsigned checks[CHAINS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // default size
  wv_bdt_engine_if #(
      .NUM_TREES (16),
      .TREE_DEPTH(4)
  ) bus (
      .clk(clk)
  );

  wv_bdt_engine_chain #(
      .NUM_TREES (16),
      .TREE_DEPTH(4)
  ) dut (
      .bus(bus)
  );

  wv_bdt_engine_agent #(
      .NUM_TREES  (16),
      .TREE_DEPTH (4),
      .CHAIN      ("default"),
      .CHAIN_INDEX(0)
  ) agent (
      .bus   (bus),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  // fewest trees and levels
  wv_bdt_engine_if #(
      .NUM_TREES (2),
      .TREE_DEPTH(1)
  ) bus_small (
      .clk(clk)
  );

  wv_bdt_engine_chain #(
      .NUM_TREES (2),
      .TREE_DEPTH(1)
  ) dut_small (
      .bus(bus_small)
  );

  wv_bdt_engine_agent #(
      .NUM_TREES  (2),
      .TREE_DEPTH (1),
      .CHAIN      ("small"),
      .CHAIN_INDEX(1)
  ) agent_small (
      .bus   (bus_small),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  // most trees and levels
  wv_bdt_engine_if #(
      .NUM_TREES (16),
      .TREE_DEPTH(7)
  ) bus_deep (
      .clk(clk)
  );

  wv_bdt_engine_chain #(
      .NUM_TREES (16),
      .TREE_DEPTH(7)
  ) dut_deep (
      .bus(bus_deep)
  );

  wv_bdt_engine_agent #(
      .NUM_TREES  (16),
      .TREE_DEPTH (7),
      .CHAIN      ("deep"),
      .CHAIN_INDEX(2)
  ) agent_deep (
      .bus   (bus_deep),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  // a single tree
  wv_bdt_engine_if #(
      .NUM_TREES (1),
      .TREE_DEPTH(2)
  ) bus_single (
      .clk(clk)
  );

  wv_bdt_engine_chain #(
      .NUM_TREES (1),
      .TREE_DEPTH(2)
  ) dut_single (
      .bus(bus_single)
  );

  wv_bdt_engine_agent #(
      .NUM_TREES  (1),
      .TREE_DEPTH (2),
      .CHAIN      ("single"),
      .CHAIN_INDEX(3)
  ) agent_single (
      .bus   (bus_single),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  // an odd number of trees
  wv_bdt_engine_if #(
      .NUM_TREES (7),
      .TREE_DEPTH(5)
  ) bus_odd (
      .clk(clk)
  );

  wv_bdt_engine_chain #(
      .NUM_TREES (7),
      .TREE_DEPTH(5)
  ) dut_odd (
      .bus(bus_odd)
  );

  wv_bdt_engine_agent #(
      .NUM_TREES  (7),
      .TREE_DEPTH (5),
      .CHAIN      ("odd"),
      .CHAIN_INDEX(4)
  ) agent_odd (
      .bus   (bus_odd),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  initial begin
    int unsigned total_errors;
    int unsigned total_checks;
    int unsigned waited;
    waited = 0;
    while (done !== '1 && waited < WATCHDOG_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    total_errors = 0;
    total_checks = 0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      total_errors += errors[chain];
      total_checks += checks[chain];
    end
    if (done !== '1) begin
      $error("watchdog expired after %0d cycles", waited);
      total_errors++;
    end
    $display("%0d checks, %0d errors", total_checks, total_errors);
    if (total_errors == 0 && total_checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
