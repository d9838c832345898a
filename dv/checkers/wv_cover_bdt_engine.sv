module wv_cover_bdt_engine
  import wv_bdt_pkg::*;
#(
    parameter  int unsigned NUM_TREES  = 16,
    parameter  int unsigned TREE_DEPTH = 4,
    localparam int unsigned NUM_NODES  = (1 << TREE_DEPTH) - 1
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      in_frame_l0,
    input logic                                                      valid_l0,
    input logic                                                      eg_l0,
    input feature_t [NUM_FEATURES-1:0]                               features_engine_values_l0,
    input node_t    [ NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_NODES-1:0] store_engine_nodes
);

  localparam feature_t FEATURE_FULL = '1;

  node_t    root;
  feature_t root_value;

  // root of tree 0 for the candidate at level 0
  assign root = store_engine_nodes[eg_l0][0][0];
  assign root_value = features_engine_values_l0[root.feature];

  c_root_at_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) valid_l0 && root_value == root.threshold);

  c_root_full_scale_at_threshold :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_l0 && root_value == FEATURE_FULL && root.threshold == FEATURE_FULL);

  // slots of a frame without a valid candidate pass the levels with their paths held
  c_invalid_candidate :
  cover property (@(posedge clk) disable iff (!rst_n) in_frame_l0 && !valid_l0);

endmodule

bind wv_bdt_engine wv_cover_bdt_engine #(
    .NUM_TREES (NUM_TREES),
    .TREE_DEPTH(TREE_DEPTH)
) u_cover (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .in_frame_l0              (features_engine_tag_l0.in_frame),
    .valid_l0                 (features_engine_tag_l0.valid),
    .eg_l0                    (features_engine_tag_l0.eg),
    .features_engine_values_l0(features_engine_values_l0),
    .store_engine_nodes       (store_engine_nodes)
);
