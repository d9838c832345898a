module wv_bdt_model_store
  import wv_pkg::PAYLOAD_W;
  import wv_pkg::SIDEBAND_W;
  import wv_bdt_pkg::*;
#(
    parameter  int unsigned NUM_TREES  = 16,
    parameter  int unsigned TREE_DEPTH = 4,
    localparam int unsigned NUM_NODES  = (1 << TREE_DEPTH) - 1,
    localparam int unsigned NUM_LEAVES = 1 << TREE_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input slot_t rx_slot_x1,
    input logic ctrl_store_write,
    input logic ctrl_store_commit,
    input model_addr_t ctrl_store_addr,
    input logic [BIAS_W-1:0] ctrl_store_wdata,
    output logic [BIAS_W-1:0] store_ctrl_rdata,
    output logic store_ctrl_busy,
    output epoch_t store_epoch,
    output logic store_configured,
    output node_t [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_NODES-1:0] store_engine_nodes,
    output logic [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] store_score_leaves,
    output logic [NUM_CLASSES-1:0][BIAS_W-1:0] store_score_bias
);

  // read mux sizes, padded to powers of two
  localparam int unsigned TREE_SELECT_W = NUM_TREES > 1 ? $clog2(NUM_TREES) : 1;
  localparam int unsigned TREE_SLOTS = 1 << TREE_SELECT_W;
  localparam int unsigned NODE_SLOTS = 1 << TREE_DEPTH;

  // copy token, copy_line[i] is high i + 1 cycles after a take with a frame
  localparam int unsigned COPY_LEVEL0 = STAGE_LEVEL0 - STAGE_RX - 2;
  localparam int unsigned COPY_LEAVES = COPY_LEVEL0 + TREE_DEPTH;
  localparam int unsigned COPY_BIAS = COPY_LEAVES + 1;
  localparam int unsigned COPY_LINE_LEN = COPY_BIAS + 1;

  // input register cycles without a frame slot before an at-once copy, the current one excluded
  localparam int unsigned IDLE_FULL = stage_score(TREE_DEPTH) - 1;
  localparam int unsigned IDLE_W = $clog2(IDLE_FULL + 1);

  node_t [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_NODES-1:0] staging_nodes;
  logic [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] staging_leaves;
  logic [NUM_CLASSES-1:0][BIAS_W-1:0] staging_bias;

  logic [NUM_CLASSES-1:0] class_write;
  logic [NUM_TREES-1:0] tree_hit;
  logic [NUM_NODES-1:0] node_hit;
  logic [NUM_LEAVES-1:0] leaf_hit;

  node_t [NUM_CLASSES-1:0][TREE_SLOTS-1:0][NODE_SLOTS-1:0] read_nodes;
  logic [NUM_CLASSES-1:0][TREE_SLOTS-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] read_leaves;
  logic [TREE_SELECT_W-1:0] read_tree;
  logic [TREE_DEPTH-1:0] read_index;
  node_t [NUM_CLASSES-1:0][NODE_SLOTS-1:0] tree_nodes;
  logic [NUM_CLASSES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] tree_leaves;
  node_t [NODE_SLOTS-1:0] class_nodes;
  logic [NUM_LEAVES-1:0][LEAF_W-1:0] class_leaves;
  node_t read_node;
  logic [LEAF_W-1:0] read_leaf;

  logic commit_pending;
  logic [IDLE_W-1:0] idle_count;
  logic commit_with_frame;
  logic commit_at_once;
  logic commit_take;
  logic copy_end;
  logic [COPY_LINE_LEN-1:0] copy_line;
  logic [TREE_DEPTH-1:0] level_copy;
  logic [NUM_NODES-1:0] node_copy;
  logic leaf_copy;
  logic bias_copy;

  logic [POSITION_W+PAYLOAD_W+SIDEBAND_W-1:0] slot_unused;

  // the store reads only the frame bits of the input register
  assign slot_unused = {rx_slot_x1.position, rx_slot_x1.payload, rx_slot_x1.sideband};

  // staging write decode
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      class_write[class_index] = ctrl_store_write && ctrl_store_addr.eg == 1'(class_index);
    end
    for (int tree = 0; tree < NUM_TREES; tree++) begin
      tree_hit[tree] = ctrl_store_addr.kind != MODEL_BIAS &&
          ctrl_store_addr.tree == TREE_INDEX_W'(tree);
    end
    for (int node = 0; node < NUM_NODES; node++) begin
      node_hit[node] = ctrl_store_addr.kind == MODEL_NODE &&
          ctrl_store_addr.index == MODEL_INDEX_W'(node);
    end
    for (int leaf = 0; leaf < NUM_LEAVES; leaf++) begin
      leaf_hit[leaf] = ctrl_store_addr.kind == MODEL_LEAF &&
          ctrl_store_addr.index == MODEL_INDEX_W'(leaf);
    end
  end

  // staging copy
  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int tree = 0; tree < NUM_TREES; tree++) begin
        for (int node = 0; node < NUM_NODES; node++) begin
          if (class_write[class_index] && tree_hit[tree] && node_hit[node]) begin
            staging_nodes[class_index][tree][node] <= ctrl_store_wdata[NODE_W-1:0];
          end
        end
        for (int leaf = 0; leaf < NUM_LEAVES; leaf++) begin
          if (class_write[class_index] && tree_hit[tree] && leaf_hit[leaf]) begin
            staging_leaves[class_index][tree][leaf] <= ctrl_store_wdata[LEAF_W-1:0];
          end
        end
      end
      if (class_write[class_index] && ctrl_store_addr.kind == MODEL_BIAS) begin
        staging_bias[class_index] <= ctrl_store_wdata;
      end
    end
  end

  // staging read, tree first
  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_read_class
    for (genvar tree = 0; tree < TREE_SLOTS; tree++) begin : g_read_tree
      if (tree < NUM_TREES) begin : g_tree
        assign read_nodes[class_index][tree]  = {node_t'(0), staging_nodes[class_index][tree]};
        assign read_leaves[class_index][tree] = staging_leaves[class_index][tree];
      end else begin : g_absent
        assign read_nodes[class_index][tree]  = '0;
        assign read_leaves[class_index][tree] = '0;
      end
    end

    assign tree_nodes[class_index]  = read_nodes[class_index][read_tree];
    assign tree_leaves[class_index] = read_leaves[class_index][read_tree];
  end

  assign read_tree = ctrl_store_addr.tree[TREE_SELECT_W-1:0];
  assign read_index = ctrl_store_addr.index[TREE_DEPTH-1:0];
  assign class_nodes = tree_nodes[ctrl_store_addr.eg];
  assign class_leaves = tree_leaves[ctrl_store_addr.eg];
  assign read_node = class_nodes[read_index];
  assign read_leaf = class_leaves[read_index];

  always_comb begin
    case (ctrl_store_addr.kind)
      MODEL_NODE: store_ctrl_rdata = BIAS_W'(read_node);
      MODEL_LEAF: store_ctrl_rdata = BIAS_W'(read_leaf);
      default:    store_ctrl_rdata = staging_bias[ctrl_store_addr.eg];
    endcase
  end

  // input register idle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count <= IDLE_W'(IDLE_FULL);
    end else if (rx_slot_x1.in_frame) begin
      idle_count <= '0;
    end else if (idle_count != IDLE_W'(IDLE_FULL)) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  // commit take
  assign commit_with_frame = commit_pending && rx_slot_x1.in_frame && rx_slot_x1.first;
  assign commit_at_once = commit_pending && !rx_slot_x1.in_frame &&
      idle_count == IDLE_W'(IDLE_FULL);
  assign commit_take = commit_with_frame || commit_at_once;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending <= 1'b0;
    end else if (ctrl_store_commit || commit_take) begin
      commit_pending <= ctrl_store_commit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_line <= '0;
    end else if (commit_with_frame || (|copy_line)) begin
      copy_line <= {copy_line[COPY_LINE_LEN-2:0], commit_with_frame};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_epoch      <= '0;
      store_configured <= 1'b0;
    end else if (commit_take) begin
      store_epoch      <= store_epoch + 1'b1;
      store_configured <= 1'b1;
    end
  end

  // pending from the commit write to the last copy
  assign copy_end = commit_at_once || copy_line[COPY_BIAS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_ctrl_busy <= 1'b0;
    end else if (ctrl_store_commit || copy_end) begin
      store_ctrl_busy <= ctrl_store_commit;
    end
  end

  // copy enables, each level one cycle before the frame's first candidate reaches it
  for (genvar level = 0; level < TREE_DEPTH; level++) begin : g_level
    assign level_copy[level] = commit_at_once || copy_line[COPY_LEVEL0+level];

    for (genvar position = 0; position < (1 << level); position++) begin : g_node
      assign node_copy[(1<<level)-1+position] = level_copy[level];
    end
  end

  assign leaf_copy = commit_at_once || copy_line[COPY_LEAVES];
  assign bias_copy = copy_end;

  // active copy
  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int tree = 0; tree < NUM_TREES; tree++) begin
        for (int node = 0; node < NUM_NODES; node++) begin
          if (node_copy[node]) begin
            store_engine_nodes[class_index][tree][node] <= staging_nodes[class_index][tree][node];
          end
        end
        if (leaf_copy) begin
          store_score_leaves[class_index][tree] <= staging_leaves[class_index][tree];
        end
      end
      if (bias_copy) begin
        store_score_bias[class_index] <= staging_bias[class_index];
      end
    end
  end

endmodule
