module wv_bdt_tree_slot
  import wv_bdt_pkg::*;
#(
    parameter  int unsigned TREE_DEPTH = 4,
    localparam int unsigned NUM_NODES  = (1 << TREE_DEPTH) - 1
) (
    input  logic                                         clk,
    input  logic     [ TREE_DEPTH-1:0]                   engine_slot_valid_ln,
    input  logic     [ TREE_DEPTH-1:0]                   engine_slot_eg_ln,
    input  feature_t [ TREE_DEPTH-1:0][NUM_FEATURES-1:0] engine_slot_values_ln,
    input  node_t    [NUM_CLASSES-1:0][   NUM_NODES-1:0] store_slot_nodes,
    output logic     [ TREE_DEPTH-1:0]                   slot_score_path_lf
);

  // one level per stage, the level-0 decision ends up as the top path bit
  for (genvar level = 0; level < TREE_DEPTH; level++) begin : g_level
    localparam int unsigned LEVEL_NODES = 1 << level;
    localparam int unsigned FIRST_NODE = LEVEL_NODES - 1;

    node_t    [NUM_CLASSES-1:0][LEVEL_NODES-1:0] level_nodes;
    node_t                                       node;
    feature_t                                    value;
    logic                                        decision;
    logic     [        level:0]                  path_next;
    logic     [        level:0]                  path_q;

    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      assign level_nodes[class_index] = store_slot_nodes[class_index][FIRST_NODE+:LEVEL_NODES];
    end

    // node select by class and path so far
    if (level == 0) begin : g_root
      assign node      = level_nodes[engine_slot_eg_ln[level]][0];
      assign path_next = decision;
    end else begin : g_inner
      assign node      = level_nodes[engine_slot_eg_ln[level]][g_level[level-1].path_q];
      assign path_next = {g_level[level-1].path_q, decision};
    end

    // feature select and compare
    assign value    = engine_slot_values_ln[level][node.feature];
    assign decision = value >= node.threshold;

    always_ff @(posedge clk) begin
      if (engine_slot_valid_ln[level]) begin
        path_q <= path_next;
      end
    end
  end

  assign slot_score_path_lf = g_level[TREE_DEPTH-1].path_q;

endmodule
