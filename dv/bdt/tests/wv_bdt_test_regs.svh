class wv_bdt_test_regs extends wv_bdt_test;

  function new();
    super.new("regs");
  endfunction

  function void listed(output bit [15:0] addrs[$]);
    addrs = {REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_RX_LANE_ID, REG_TX_LANE_ID,
             REG_JET_PASS_THR, REG_EG_PASS_THR, REG_JET_SHIFT, REG_EG_SHIFT, REG_JET_BIAS,
             REG_EG_BIAS};
    for (int counter = 0; counter < COUNTERS; counter++) addrs.push_back(counter_address(counter));
  endfunction

  task poke(bit [15:0] addr);
    bit [31:0] value;
    env.write_reg(addr, 32'(env.rng.next64()) & ~CTRL_COMMIT);
    env.read_reg(addr, value);
  endtask

  task check_header();
    wv_bdt_header header = new();
    string path;
    bit [15:0] addrs[$];
    string names[$] = {"ID", "BUILD", "CTRL", "STATUS", "RX_LANE_ID", "TX_LANE_ID",
                       "JET_PASS_THR", "EG_PASS_THR", "JET_SHIFT", "EG_SHIFT", "JET_BIAS",
                       "EG_BIAS"};
    if (!$value$plusargs("wv_bdt_regs=%s", path)) path = "sw/wv_bdt_regs.h";
    if (!header.load(path)) begin
      check(0, $sformatf("regs: cannot read the register header %s", path));
      return;
    end
    for (int counter = 0; counter < COUNTERS; counter++) names.push_back(counter_name(counter));
    listed(addrs);
    foreach (names[i]) header.expect_value({"WV_BDT_", names[i]}, addrs[i]);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      header.expect_value({"WV_BDT_", counter_name(counter), "_MASK"}, counter_limit(counter));
    end
    header.expect_value("WV_BDT_MODEL_BASE", MODEL_BASE);
    header.expect_value("WV_BDT_MODEL_CLASS_STRIDE", MODEL_CLASS_STRIDE);
    header.expect_value("WV_BDT_MODEL_TREE_STRIDE", MODEL_TREE_STRIDE);
    header.expect_value("WV_BDT_MODEL_LEAF_OFFSET", MODEL_LEAF_OFFSET);
    header.expect_value("WV_BDT_LATENCY", LATENCY);
    header.expect_value("WV_BDT_ID_RESET", ID_VALUE);
    header.expect_value("WV_BDT_BUILD_RESET_DEFAULT", {8'h0, 8'(LATENCY), 5'h0, 3'd4, 3'h0, 5'd16});
    header.expect_value("WV_BDT_BUILD_NUM_TREES_MASK", 32'h0000_001F);
    header.expect_value("WV_BDT_BUILD_TREE_DEPTH_MASK", 32'h0000_0700);
    header.expect_value("WV_BDT_BUILD_LATENCY_MASK", 32'h00FF_0000);
    header.expect_value("WV_BDT_CTRL_COMMIT_MASK", CTRL_COMMIT);
    header.expect_value("WV_BDT_CTRL_COUNT_CLEAR_MASK", CTRL_COUNT_CLEAR);
    header.expect_value("WV_BDT_STATUS_EPOCH_MASK", 32'h0000_00FF);
    header.expect_value("WV_BDT_STATUS_COMMIT_PENDING_MASK", 32'h0000_0100);
    header.expect_value("WV_BDT_STATUS_CONFIGURED_MASK", 32'h0000_0200);
    header.expect_value("WV_BDT_RX_LANE_ID_RESET", RX_LANE_ID_RESET);
    header.expect_value("WV_BDT_TX_LANE_ID_RESET", TX_LANE_ID_RESET);
    header.expect_value("WV_BDT_RX_LANE_ID_MASK", 32'h0000_000F);
    header.expect_value("WV_BDT_TX_LANE_ID_MASK", 32'h0000_000F);
    header.expect_value("WV_BDT_PASS_THR_MASK", 32'h0003_FFFF);
    header.expect_value("WV_BDT_SCORE_SHIFT_MASK", 32'h0000_000F);
    header.expect_value("WV_BDT_BIAS_MASK", 32'h0000_FFFF);
    header.expect_value("WV_BDT_NODE_THRESHOLD_MASK", 32'h0000_0FFF);
    header.expect_value("WV_BDT_NODE_FEATURE_MASK", 32'h0000_7000);
    header.expect_value("WV_BDT_LEAF_MASK", 32'h0000_0FFF);
  endtask

  task window_bounds();
    int nodes = (1 << env.depth) - 1;
    int leaves = 1 << env.depth;
    for (int c = 0; c < CLASSES; c++) begin
      for (int t = 0; t < MAX_TREES; t++) begin
        poke(node_address(c, t, 0));
        poke(leaf_address(c, t, 0));
        poke(node_address(c, t, nodes - 1));
        poke(leaf_address(c, t, leaves - 1));
        if (nodes < MAX_LEAVES) poke(node_address(c, t, nodes));
        if (leaves < MAX_LEAVES) poke(leaf_address(c, t, leaves));
        poke(node_address(c, t, MAX_LEAVES - 1));
        poke(leaf_address(c, t, MAX_LEAVES - 1));
      end
    end
    // every word of one tree's window
    for (int i = 0; i < MAX_LEAVES; i++) begin
      bit [31:0] value;
      env.read_reg(node_address(1, env.trees - 1, i), value);
      env.read_reg(leaf_address(1, env.trees - 1, i), value);
    end
  endtask

  virtual task body();
    bit [15:0] addrs[$];
    bit [15:0] unlisted[$];
    bit [31:0] value;
    wv_bdt_apb_result_t result;
    wv_bdt_forest forest = env.random_forest();

    check_header();

    // reset values
    listed(addrs);
    foreach (addrs[i]) env.read_reg(addrs[i], value);

    // read and write
    foreach (addrs[i]) repeat (3) poke(addrs[i]);
    env.write_reg(REG_CTRL, CTRL_COUNT_CLEAR);
    env.read_reg(REG_CTRL, value);

    // unaligned and unlisted addresses
    foreach (addrs[i]) for (int offset = 1; offset < 4; offset++) poke(addrs[i] + 16'(offset));
    unlisted = {16'h0018, 16'h001C, 16'h0038, 16'h003C, 16'h0060, 16'h0064, 16'h00FC, 16'h0100,
                16'h1000, 16'h2000, 16'h3FFC, 16'hC000, 16'hC200, 16'hFFFC};
    foreach (unlisted[i]) poke(unlisted[i]);
    repeat (40) poke(16'(env.rng.below('h4000)));
    repeat (40) poke(16'(env.rng.range('hC000, 'hFFFF)));
    window_bounds();
    repeat (100) poke(16'(env.rng.range('h4000, 'hBFFF)));

    // staging read-back
    env.write_forest(forest);
    for (int c = 0; c < CLASSES; c++) begin
      for (int t = 0; t < env.trees; t++) begin
        for (int n = 0; n < forest.nodes(); n++) env.read_reg(node_address(c, t, n), value);
        for (int j = 0; j < forest.leaves(); j++) env.read_reg(leaf_address(c, t, j), value);
      end
      env.read_reg(bias_address(c), value);
    end

    // commits without traffic, then with traffic, where staging writes and a second commit wait
    env.commit(result);
    repeat (3) env.read_reg(REG_STATUS, value);
    env.start_traffic();
    env.wait_cycles(40);
    for (int i = 0; i < 12; i++) begin
      env.commit(result);
      case (i % 6)
        0: env.write_reg(node_address(0, 0, 0), forest.node_word(0, 0, 0));
        1: env.write_reg(leaf_address(1, env.trees - 1, 0), forest.leaf_word(1, env.trees - 1, 0));
        2: env.write_reg(REG_EG_BIAS, {16'h0, forest.bias[1]});
        3: env.commit(result);
        4: begin
          env.read_reg(REG_STATUS, value);
          env.write_reg(REG_CTRL, CTRL_COUNT_CLEAR);
          env.write_reg(REG_JET_SHIFT, 32'h3);
          env.read_reg(node_address(0, 1, 1), value);
          env.write(leaf_address(0, 0, MAX_LEAVES - 1) + 16'(env.rng.range(0, 1)), 32'h1, result);
          note($sformatf("regs: erroneous model window write with a commit pending, %0d waits",
                         result.waits));
        end
        default: env.write_reg(REG_CTRL, CTRL_COMMIT | CTRL_COUNT_CLEAR);
      endcase
      repeat (4) env.read_reg(REG_STATUS, value);
      env.wait_cycles(env.rng.range(0, 20));
    end
    check(env.apb.waited > 0, "regs: no transfer waited for a pending commit");

    // the epoch wraps after 256 commits
    env.drain();
    repeat (256) env.commit(result);
    env.read_reg(REG_STATUS, value);
    env.start_traffic();
    env.wait_cycles(WORDS * 4);
  endtask

endclass

initial begin
  static wv_bdt_test_regs test = new();
  tests.push_back(test);
end
