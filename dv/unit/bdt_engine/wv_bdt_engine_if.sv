interface wv_bdt_engine_if #(
    parameter int unsigned NUM_TREES  = 16,
    parameter int unsigned TREE_DEPTH = 4
) (
    input logic clk
);
  import wv_bdt_pkg::*;

  localparam int unsigned NUM_NODES = (1 << TREE_DEPTH) - 1;
  localparam int unsigned NUM_LEAVES = 1 << TREE_DEPTH;

  logic rst_n;

  // engine
  tag_t features_engine_tag_l0;
  feature_t [NUM_FEATURES-1:0] features_engine_values_l0;
  node_t [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_NODES-1:0] store_engine_nodes;
  tag_t engine_score_tag_lf;
  logic [NUM_TREES-1:0][TREE_DEPTH-1:0] engine_score_path_lf;

  // score unit
  logic [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] store_score_leaves;
  logic [NUM_CLASSES-1:0][BIAS_W-1:0] store_score_bias;
  score_cfg_t ctrl_score_cfg;
  tag_t score_framer_tag_res;
  result_t score_framer_result_res;

endinterface
