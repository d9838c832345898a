module wv_bdt_engine_checker
  import wv_bdt_pkg::*;
#(
    parameter  int unsigned NUM_TREES  = 16,
    parameter  int unsigned TREE_DEPTH = 4,
    localparam int unsigned NUM_NODES  = (1 << TREE_DEPTH) - 1
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input tag_t                                                       features_engine_tag_l0,
    input feature_t [NUM_FEATURES-1:0]                                features_engine_values_l0,
    input node_t    [ NUM_CLASSES-1:0][ NUM_TREES-1:0][NUM_NODES-1:0] store_engine_nodes,
    input tag_t                                                       engine_score_tag_lf,
    input logic     [   NUM_TREES-1:0][TREE_DEPTH-1:0]                engine_score_path_lf
);

  // Keep this checker out of line. Verilator would otherwise inline it into the bench's
  // largest evaluation functions, which then compile noticeably slower.
  /*verilator no_inline_module*/

  logic     [TREE_DEPTH:1]                   in_frame_q;
  logic     [TREE_DEPTH:1]                   first_q;
  logic     [TREE_DEPTH:1]                   valid_q;
  tag_t     [TREE_DEPTH:1]                   tag_q;
  feature_t [TREE_DEPTH:1][NUM_FEATURES-1:0] values_q;

  // control bits expected at the leaf stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= '0;
      first_q    <= '0;
      valid_q    <= '0;
    end else begin
      in_frame_q[1] <= features_engine_tag_l0.in_frame;
      first_q[1]    <= features_engine_tag_l0.first;
      valid_q[1]    <= features_engine_tag_l0.valid;
      for (int level = 2; level <= TREE_DEPTH; level++) begin
        in_frame_q[level] <= in_frame_q[level-1];
        first_q[level]    <= first_q[level-1];
        valid_q[level]    <= valid_q[level-1];
      end
    end
  end

  // tag and features of the candidate now at each later level
  always_ff @(posedge clk) begin
    tag_q[1]    <= features_engine_tag_l0;
    values_q[1] <= features_engine_values_l0;
    for (int level = 2; level <= TREE_DEPTH; level++) begin
      tag_q[level]    <= tag_q[level-1];
      values_q[level] <= values_q[level-1];
    end
  end

  // tag delay
  a_tag_control_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      {engine_score_tag_lf.in_frame, engine_score_tag_lf.first, engine_score_tag_lf.valid} ==
      {in_frame_q[TREE_DEPTH], first_q[TREE_DEPTH], valid_q[TREE_DEPTH]})
  else $error("engine tag control bits not delayed by exactly %0d cycles", TREE_DEPTH);

  a_tag_data_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_score_tag_lf.in_frame |-> engine_score_tag_lf.eg == tag_q[TREE_DEPTH].eg &&
      engine_score_tag_lf.position == tag_q[TREE_DEPTH].position)
  else $error("engine tag class or position not delayed by exactly %0d cycles", TREE_DEPTH);

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {engine_score_tag_lf.in_frame, engine_score_tag_lf.first, engine_score_tag_lf.valid}
  ))
  else $error("engine tag control bits unknown");

  a_valid_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      features_engine_tag_l0.valid |-> features_engine_tag_l0.in_frame)
  else $error("engine takes a valid candidate outside a frame");

  // A level's decision depends only on the candidate's features, its class, the nodes
  // of that level as read while the candidate was at it, and the decisions above it.
  for (genvar tree = 0; tree < NUM_TREES; tree++) begin : g_tree
    for (genvar level = 0; level < TREE_DEPTH; level++) begin : g_level
      localparam int unsigned LEVEL_NODES = 1 << level;
      localparam int unsigned FIRST_NODE = LEVEL_NODES - 1;
      localparam int unsigned LEVEL_DELAY = TREE_DEPTH - level;

      typedef node_t [NUM_CLASSES-1:0][LEVEL_NODES-1:0] level_nodes_t;

      level_nodes_t                 level_nodes;
      level_nodes_t [LEVEL_DELAY:1] level_nodes_q;

      function automatic logic decision(input level_nodes_t nodes,
                                        input feature_t [NUM_FEATURES-1:0] values, input logic eg,
                                        input logic [TREE_DEPTH-1:0] path);
        node_t node;
        node = nodes[eg][int'(path>>LEVEL_DELAY)];
        return values[node.feature] >= node.threshold;
      endfunction

      for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
        assign level_nodes[class_index] =
            store_engine_nodes[class_index][tree][FIRST_NODE+:LEVEL_NODES];
      end

      // nodes that the candidate now at the leaf stage read at this level
      always_ff @(posedge clk) begin
        level_nodes_q[1] <= level_nodes;
        for (int delay = 2; delay <= LEVEL_DELAY; delay++) begin
          level_nodes_q[delay] <= level_nodes_q[delay-1];
        end
      end

      a_path_bit :
      assert property (@(posedge clk) disable iff (!rst_n)
          engine_score_tag_lf.valid |->
          engine_score_path_lf[tree][LEVEL_DELAY-1] == decision(
          level_nodes_q[LEVEL_DELAY],
          values_q[TREE_DEPTH],
          engine_score_tag_lf.eg,
          engine_score_path_lf[tree]
      ))
      else
        $error(
            "engine tree %0d level %0d decision differs from the nodes read at that level",
            tree,
            level
        );
    end

    a_path_known :
    assert property (@(posedge clk) disable iff (!rst_n) engine_score_tag_lf.valid |-> !$isunknown(
        engine_score_path_lf[tree]
    ))
    else $error("engine tree %0d path unknown for a valid candidate", tree);
  end

endmodule

bind wv_bdt_engine wv_bdt_engine_checker #(
    .NUM_TREES (NUM_TREES),
    .TREE_DEPTH(TREE_DEPTH)
) u_engine_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .features_engine_tag_l0   (features_engine_tag_l0),
    .features_engine_values_l0(features_engine_values_l0),
    .store_engine_nodes       (store_engine_nodes),
    .engine_score_tag_lf      (engine_score_tag_lf),
    .engine_score_path_lf     (engine_score_path_lf)
);
