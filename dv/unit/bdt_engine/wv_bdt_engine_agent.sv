module wv_bdt_engine_agent
  import wv_bdt_pkg::*;
  import wv_bdt_engine_tb_pkg::*;
#(
    parameter int unsigned NUM_TREES   = 16,
    parameter int unsigned TREE_DEPTH  = 4,
    parameter string       CHAIN       = "default",
    parameter int unsigned CHAIN_INDEX = 0
) (
    wv_bdt_engine_if bus,
    output logic done,
    output int unsigned errors,
    output int unsigned checks
);

  wv_bdt_engine_env env;

  // loop bounds are variables, so that Verilator does not unroll the bench's loops
  int trees;
  int depth;
  int leaf_count;

  // store ports, for the parts that the last copies changed
  function automatic void pack_store();
    for (int level = 0; level < depth; level++) begin
      if (!env.repack[level]) continue;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int tree = 0; tree < trees; tree++) begin
          for (int index = 0; index < (1 << level); index++) begin
            int node = heap_node(level, index);
            node_t word;
            word.feature = FEATURE_INDEX_W'(env.active.feature[cls][tree][node]);
            word.threshold = THRESHOLD_W'(env.active.threshold[cls][tree][node]);
            bus.store_engine_nodes[cls][tree][node] = word;
          end
        end
      end
    end
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (env.repack[depth]) begin
        for (int tree = 0; tree < trees; tree++) begin
          for (int leaf = 0; leaf < leaf_count; leaf++) begin
            bus.store_score_leaves[cls][tree][leaf] = LEAF_W'(env.active.leaf[cls][tree][leaf]);
          end
        end
      end
      if (env.repack[depth+1]) bus.store_score_bias[cls] = BIAS_W'(env.active.bias[cls]);
    end
    foreach (env.repack[part]) env.repack[part] = 1'b0;
  endfunction

  function automatic void check_outputs();
    path_t path;
    foreach (path[tree]) path[tree] = '0;
    for (int tree = 0; tree < trees; tree++) begin
      path[tree] = MAX_TREE_DEPTH'(bus.engine_score_path_lf[tree]);
    end
    env.check_outputs(bus.engine_score_tag_lf, path, bus.score_framer_tag_res,
                      bus.score_framer_result_res);
  endfunction

  initial begin
    string test_name;
    int unsigned seed;
    wv_bdt_slot slot;
    trees = NUM_TREES;
    depth = TREE_DEPTH;
    leaf_count = 1 << TREE_DEPTH;
    done = 1'b0;
    errors = 0;
    checks = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env = new(CHAIN, NUM_TREES, TREE_DEPTH, seed, CHAIN_INDEX);
    env.plan_test(test_name);

    bus.rst_n = 1'b0;
    bus.features_engine_tag_l0 = '0;
    bus.features_engine_values_l0 = '0;
    bus.ctrl_score_cfg = '0;
    pack_store();
    @(negedge bus.clk);

    // one slot a cycle: check the outputs, drive the inputs, then step the reference
    while (env.plan.size() > 0) begin
      slot = env.plan.pop_front();
      if (slot.reset_cycles > 0) begin
        for (int count = 0; count < slot.reset_cycles; count++) begin
          check_outputs();
          bus.rst_n = 1'b0;
          env.begin_reset();
          pack_store();
          bus.features_engine_tag_l0 = '0;
          bus.features_engine_values_l0 = env.random_features();
          bus.ctrl_score_cfg = env.port_cfg;
          // the reset is asynchronous, so the tags clear before the next clock edge
          if (count == 0) begin
            #1;
            env.check_idle_tag("engine tag in reset,", bus.engine_score_tag_lf);
            env.check_idle_tag("score tag in reset,", bus.score_framer_tag_res);
          end
          env.cycle++;
          @(negedge bus.clk);
        end
      end else begin
        check_outputs();
        bus.rst_n = 1'b1;
        env.begin_slot(slot);
        pack_store();
        bus.features_engine_tag_l0 = slot.tag;
        bus.features_engine_values_l0 = slot.values;
        bus.ctrl_score_cfg = env.port_cfg;
        env.step_model(slot, 1'b1);
        env.cycle++;
        @(negedge bus.clk);
      end
    end

    env.check_test(test_name);
    errors = env.errors;
    checks = env.checks;
    done   = 1'b1;
  end

endmodule
