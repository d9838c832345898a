module wv_bdt_engine_chain #(
    parameter int unsigned NUM_TREES  = 16,
    parameter int unsigned TREE_DEPTH = 4
) (
    wv_bdt_engine_if bus
);

  wv_bdt_engine #(
      .NUM_TREES (NUM_TREES),
      .TREE_DEPTH(TREE_DEPTH)
  ) engine (
      .clk                      (bus.clk),
      .rst_n                    (bus.rst_n),
      .features_engine_tag_l0   (bus.features_engine_tag_l0),
      .features_engine_values_l0(bus.features_engine_values_l0),
      .store_engine_nodes       (bus.store_engine_nodes),
      .engine_score_tag_lf      (bus.engine_score_tag_lf),
      .engine_score_path_lf     (bus.engine_score_path_lf)
  );

  wv_bdt_score #(
      .NUM_TREES (NUM_TREES),
      .TREE_DEPTH(TREE_DEPTH)
  ) score (
      .clk                    (bus.clk),
      .rst_n                  (bus.rst_n),
      .engine_score_tag_lf    (bus.engine_score_tag_lf),
      .engine_score_path_lf   (bus.engine_score_path_lf),
      .store_score_leaves     (bus.store_score_leaves),
      .store_score_bias       (bus.store_score_bias),
      .ctrl_score_cfg         (bus.ctrl_score_cfg),
      .score_framer_tag_res   (bus.score_framer_tag_res),
      .score_framer_result_res(bus.score_framer_result_res)
  );

endmodule
