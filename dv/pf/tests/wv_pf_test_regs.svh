class wv_pf_test_regs extends wv_pf_test;

  function new();
    super.new("regs");
  endfunction

  function void listed(output bit [15:0] addrs[$], output string names[$]);
    addrs = {
      REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_CALO_LANE_ID, REG_TRACK_LANE_ID, REG_OUT_LANE_ID
    };
    names = {"ID", "BUILD", "CTRL", "STATUS", "CALO_LANE_ID", "TRACK_LANE_ID", "OUT_LANE_ID"};
    for (int setting = 0; setting < SETTINGS; setting++) begin
      addrs.push_back(setting_address(setting));
      names.push_back(setting_name(setting));
    end
    for (int counter = 0; counter < COUNTERS; counter++) begin
      addrs.push_back(counter_address(counter));
      names.push_back(counter_name(counter));
    end
  endfunction

  // the header must give the addresses, masks and reset values of the specification
  task check_header();
    bit [15:0] addrs[$];
    string names[$];
    if (!env.header_loaded) begin
      check(0, $sformatf("regs: cannot read the register header %s", env.header.path));
      return;
    end
    listed(addrs, names);
    foreach (names[i]) env.header.expect_value({"WV_PF_", names[i]}, addrs[i]);
    for (int setting = 0; setting < SETTINGS; setting++) begin
      env.header.expect_value({"WV_PF_", setting_name(setting), "_MASK"}, setting_mask(setting));
      env.header.expect_value({"WV_PF_", setting_name(setting), "_RESET"}, setting_reset(setting));
    end
    for (int counter = 0; counter < COUNTERS; counter++) begin
      env.header.expect_value({"WV_PF_", counter_name(counter), "_MASK"}, counter_limit(counter));
    end
    env.header.expect_value("WV_PF_ID_RESET", ID_VALUE);
    env.header.expect_value("WV_PF_LATENCY_EXTRA", LATENCY_EXTRA);
    env.header.expect_value("WV_PF_BUILD_TRACK_WAIT_MASK", 32'h0000_000F);
    env.header.expect_value("WV_PF_BUILD_LATENCY_MASK", 32'h00FF_0000);
    env.header.expect_value("WV_PF_CTRL_PUPPI_EN_MASK", CTRL_PUPPI_EN);
    env.header.expect_value("WV_PF_CTRL_COUNT_CLEAR_MASK", CTRL_COUNT_CLEAR);
    env.header.expect_value("WV_PF_CTRL_RESET", 1);
    env.header.expect_value("WV_PF_STATUS_SLOT0_MASK", 32'h0000_000F);
    env.header.expect_value("WV_PF_STATUS_SLOT1_MASK", 32'h0000_00F0);
    env.header.expect_value("WV_PF_STATUS_TURN_MASK", 32'h0000_0100);
    env.header.expect_value("WV_PF_CALO_LANE_ID_RESET", CALO_LANE_ID_RESET);
    env.header.expect_value("WV_PF_TRACK_LANE_ID_RESET", TRACK_LANE_ID_RESET);
    env.header.expect_value("WV_PF_OUT_LANE_ID_RESET", OUT_LANE_ID_RESET);
  endtask

  task poke(bit [15:0] addr, bit [31:0] data);
    bit [31:0] value;
    env.write_reg(addr, data);
    env.read_reg(addr, value);
  endtask

  task read_all();
    bit [15:0] addrs[$];
    string names[$];
    bit [31:0] value;
    listed(addrs, names);
    foreach (addrs[i]) env.read_reg(addrs[i], value);
  endtask

  virtual task body();
    bit [15:0] addrs[$];
    string names[$];
    bit [15:0] unlisted[$];
    wv_pf_apb_result_t result;
    int errors = 0;
    check_header();
    listed(addrs, names);

    // reset values
    read_all();

    // masks and read-only registers, counting no clear
    foreach (addrs[i]) begin
      poke(addrs[i], 32'hFFFF_FFFD);
      poke(addrs[i], 32'h0);
      poke(addrs[i], env.rng.bits(32) & ~CTRL_COUNT_CLEAR);
    end
    env.write_reg(REG_CTRL, CTRL_COUNT_CLEAR | CTRL_PUPPI_EN);
    read_all();

    // unaligned and unlisted addresses, which answer with PSLVERR and change nothing
    foreach (addrs[i]) begin
      for (int offset = 1; offset < 4; offset++) begin
        env.write(addrs[i] + 16'(offset), env.rng.bits(32), result);
        errors += result.slverr;
        env.read(addrs[i] + 16'(offset), result.rdata, result);
      end
    end
    unlisted = {
      16'h001C,
      16'h005C,
      16'h0060,
      16'h007C,
      16'h00C4,
      16'h00C8,
      16'h00FC,
      16'h0100,
      16'h0180,
      16'h1000,
      16'h4008,
      16'h8080,
      16'hFFFC
    };
    foreach (unlisted[i]) poke(unlisted[i], env.rng.bits(32));
    repeat (60) poke(16'(env.rng.bits(16)), env.rng.bits(32));
    repeat (60) poke(16'(env.rng.bits(8)), env.rng.bits(32));
    read_all();
    check(errors == 3 * addrs.size(), $sformatf(
          "regs: %0d unaligned writes with PSLVERR of %0d", errors, 3 * addrs.size()));

    // reset brings every register back
    foreach (addrs[i]) env.write_reg(addrs[i], env.rng.bits(32) & ~CTRL_COUNT_CLEAR);
    env.reset_dut(env.rng.range(1, 4));
    read_all();

    // the same with traffic, so counters and STATUS move
    env.start_traffic(0, 3, -17, -1);
    repeat (200) begin
      bit [31:0] value;
      int i = env.rng.below(addrs.size());
      if (env.rng.chance(30)) env.write_reg(addrs[i], env.rng.bits(32) & ~CTRL_COUNT_CLEAR);
      else env.read_reg(addrs[i], value);
    end
    env.drain();
    read_all();
  endtask

endclass

initial begin
  static wv_pf_test_regs test = new();
  tests.push_back(test);
end
