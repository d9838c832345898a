module wv_bdt_engine
  import wv_bdt_pkg::*;
#(
    parameter  int unsigned NUM_TREES  = 16,
    parameter  int unsigned TREE_DEPTH = 4,
    localparam int unsigned NUM_NODES  = (1 << TREE_DEPTH) - 1
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  tag_t                                                       features_engine_tag_l0,
    input  feature_t [NUM_FEATURES-1:0]                                features_engine_values_l0,
    input  node_t    [ NUM_CLASSES-1:0][ NUM_TREES-1:0][NUM_NODES-1:0] store_engine_nodes,
    output tag_t                                                       engine_score_tag_lf,
    output logic     [   NUM_TREES-1:0][TREE_DEPTH-1:0]                engine_score_path_lf
);

  logic     [  TREE_DEPTH:1]                   in_frame_q;
  logic     [  TREE_DEPTH:1]                   first_q;
  logic     [  TREE_DEPTH:1]                   valid_q;
  logic     [  TREE_DEPTH:1]                   eg_q;
  logic     [  TREE_DEPTH:1][  POSITION_W-1:0] position_q;

  logic     [TREE_DEPTH-1:0]                   level_valid;
  logic     [TREE_DEPTH-1:0]                   level_eg;
  feature_t [TREE_DEPTH-1:0][NUM_FEATURES-1:0] level_values;

  // tag control, reset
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

  // tag data
  always_ff @(posedge clk) begin
    eg_q[1]       <= features_engine_tag_l0.eg;
    position_q[1] <= features_engine_tag_l0.position;
    for (int level = 2; level <= TREE_DEPTH; level++) begin
      eg_q[level]       <= eg_q[level-1];
      position_q[level] <= position_q[level-1];
    end
  end

  // candidate at each level
  always_comb begin
    level_valid[0] = features_engine_tag_l0.valid;
    level_eg[0]    = features_engine_tag_l0.eg;
    for (int level = 1; level < TREE_DEPTH; level++) begin
      level_valid[level] = valid_q[level];
      level_eg[level]    = eg_q[level];
    end
  end

  // features go no further than the last level
  assign level_values[0] = features_engine_values_l0;

  for (genvar level = 1; level < TREE_DEPTH; level++) begin : g_values
    always_ff @(posedge clk) begin
      if (level_valid[level-1]) begin
        level_values[level] <= level_values[level-1];
      end
    end
  end

  // tree slots, jet and e/gamma tree t in slot t
  for (genvar tree = 0; tree < NUM_TREES; tree++) begin : g_tree
    node_t [NUM_CLASSES-1:0][NUM_NODES-1:0] tree_nodes;

    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      assign tree_nodes[class_index] = store_engine_nodes[class_index][tree];
    end

    wv_bdt_tree_slot #(
        .TREE_DEPTH(TREE_DEPTH)
    ) u_tree_slot (
        .clk                  (clk),
        .engine_slot_valid_ln (level_valid),
        .engine_slot_eg_ln    (level_eg),
        .engine_slot_values_ln(level_values),
        .store_slot_nodes     (tree_nodes),
        .slot_score_path_lf   (engine_score_path_lf[tree])
    );
  end

  // leaf stage
  always_comb begin
    engine_score_tag_lf.in_frame = in_frame_q[TREE_DEPTH];
    engine_score_tag_lf.first    = first_q[TREE_DEPTH];
    engine_score_tag_lf.valid    = valid_q[TREE_DEPTH];
    engine_score_tag_lf.eg       = eg_q[TREE_DEPTH];
    engine_score_tag_lf.position = position_q[TREE_DEPTH];
  end

endmodule
