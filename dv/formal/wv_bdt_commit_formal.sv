module wv_bdt_commit_formal
  import wv_pkg::DATA_W;
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_bdt_pkg::*;
#(
    parameter  int unsigned NUM_TREES        = 1,
    parameter  int unsigned TREE_DEPTH       = 1,
    localparam int unsigned NUM_NODES        = (1 << TREE_DEPTH) - 1,
    localparam int unsigned NUM_LEAVES       = 1 << TREE_DEPTH,
    localparam int unsigned COPY_LINE_LENGTH = stage_leaf(TREE_DEPTH) - STAGE_RX
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,
    input logic rx_valid,
    input logic [DATA_W-1:0] rx_data,
    input logic rx_running,
    input logic [POSITION_W-1:0] rx_expect,
    input logic [POSITION_W-1:0] rx_start_max_index,
    input slot_t rx_slot_x1,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic pready,
    input logic pslverr,
    input node_t [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_NODES-1:0] staging_nodes,
    input logic [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] staging_leaves,
    input logic [NUM_CLASSES-1:0][BIAS_W-1:0] staging_bias,
    input node_t [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_NODES-1:0] store_engine_nodes,
    input logic [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] store_score_leaves,
    input logic [NUM_CLASSES-1:0][BIAS_W-1:0] store_score_bias,
    input logic [TREE_DEPTH-1:0] level_copy,
    input logic leaf_copy,
    input logic bias_copy,
    input epoch_t store_epoch,
    input logic store_configured,
    input logic store_busy,
    input logic commit_pending,
    input logic [COPY_LINE_LENGTH-1:0] copy_line
);

  // active-copy groups, each copied whole: the node levels, the leaves and the biases, read by
  // a candidate in stages STAGE_LEVEL0 + group
  localparam int unsigned LEAF_GROUP = TREE_DEPTH;
  localparam int unsigned BIAS_GROUP = TREE_DEPTH + 1;
  localparam int unsigned NUM_GROUPS = TREE_DEPTH + 2;
  localparam int unsigned LINE_LENGTH = STAGE_LEVEL0 + BIAS_GROUP;

  // The copy token enters its line at the end of u = f + 1, and group g is copied at the end
  // of f + 5 + g.
  localparam int unsigned COPY_FIRST = STAGE_LEVEL0 - STAGE_RX - 2;

  localparam int unsigned CHOICE_TREE_W = NUM_TREES > 1 ? $clog2(NUM_TREES) : 1;

  // one register of the model, chosen freely for the whole run
  typedef struct packed {
    model_kind_e              kind;
    logic                     eg;
    logic [CHOICE_TREE_W-1:0] tree;
    logic [TREE_DEPTH-1:0]    index;
  } choice_t;

  typedef struct packed {
    logic   slot;
    logic   configured;
    epoch_t epoch;
  } candidate_t;

  logic                                    started = 1'b0;

  // left undriven, so the solver picks it freely
  choice_t                                 choice_free;
  choice_t                                 choice;
  logic       [NUM_GROUPS-1:0]             choice_group;
  logic       [    BIAS_W-1:0]             choice_staging;
  logic       [    BIAS_W-1:0]             choice_active;

  logic                                    slot;
  logic                                    slot_first;
  logic       [POSITION_W-1:0]             slot_position;
  logic                                    slot_taken;
  logic                                    slot_last;
  logic                                    word_due;
  logic       [POSITION_W-1:0]             word_due_index;

  logic                                    commit_access;
  epoch_t                                  commits;
  logic                                    configured;
  epoch_t                                  frame_epoch;
  logic                                    frame_configured;

  logic       [           1:0][BIAS_W-1:0] models;
  candidate_t [ LINE_LENGTH:1]             line;
  logic       [NUM_GROUPS-1:0]             group_copy;
  logic       [NUM_GROUPS-1:0]             tag_valid;
  epoch_t     [NUM_GROUPS-1:0]             tag;
  logic                                    copied_before;
  logic       [NUM_GROUPS-1:0]             copied;

  // value of the chosen register in one copy of the model
  function automatic logic [BIAS_W-1:0] chosen(
      input node_t [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_NODES-1:0] nodes,
      input logic [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] leaves,
      input logic [NUM_CLASSES-1:0][BIAS_W-1:0] bias);
    logic [BIAS_W-1:0] value;
    value = bias[choice.eg];
    for (int tree = 0; tree < NUM_TREES; tree++) begin
      for (int node = 0; node < NUM_NODES; node++) begin
        if ((choice.kind == MODEL_NODE) && (choice.tree == CHOICE_TREE_W'(tree)) &&
            (choice.index == TREE_DEPTH'(node))) begin
          value = BIAS_W'(nodes[choice.eg][tree][node]);
        end
      end
      for (int leaf = 0; leaf < NUM_LEAVES; leaf++) begin
        if ((choice.kind == MODEL_LEAF) && (choice.tree == CHOICE_TREE_W'(tree)) &&
            (choice.index == TREE_DEPTH'(leaf))) begin
          value = BIAS_W'(leaves[choice.eg][tree][leaf]);
        end
      end
    end
    return value;
  endfunction

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (!started) begin
      choice <= choice_free;
    end
  end

  // the chosen register exists
  always_comb begin
    assume ((choice.kind == MODEL_NODE) || (choice.kind == MODEL_LEAF) ||
            (choice.kind == MODEL_BIAS));
    assume ((choice.kind != MODEL_BIAS) || ((choice.tree == '0) && (choice.index == '0)));
    assume (32'(choice.tree) < NUM_TREES);
    assume ((choice.kind != MODEL_NODE) || (32'(choice.index) < NUM_NODES));
  end

  always_comb begin
    choice_group = '0;
    for (int level = 0; level < TREE_DEPTH; level++) begin
      choice_group[level] = (choice.kind == MODEL_NODE) &&
          (32'(choice.index) + 1 >= (1 << level)) && (32'(choice.index) + 1 < (2 << level));
    end
    choice_group[LEAF_GROUP] = choice.kind == MODEL_LEAF;
    choice_group[BIAS_GROUP] = choice.kind == MODEL_BIAS;
  end

  // frames on the rx pins, whose output timing the latency proof covers
  wv_bdt_slots_formal #(
      .OUTPUT_CHECKS(1'b0)
  ) u_slots (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .rx_valid          (rx_valid),
      .rx_index          (rx_data[DATA_W-1-:POSITION_W]),
      .rx_running        (rx_running),
      .rx_expect         (rx_expect),
      .rx_start_max_index(rx_start_max_index),
      .rx_slot_x1        (rx_slot_x1),
      .tx_valid          (1'b0),
      .tx_index          ('0),
      .slot              (slot),
      .slot_first        (slot_first),
      .slot_position     (slot_position),
      .slot_taken        (slot_taken),
      .slot_last         (slot_last),
      .word_due          (word_due),
      .word_due_index    (word_due_index)
  );

  // commits and frame epochs
  wv_bdt_commits_formal #(
      .COPY_LINE_LENGTH(COPY_LINE_LENGTH)
  ) u_commits (
      .clk             (clk),
      .rst_sync_n      (rst_sync_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .slot_first      (slot_first),
      .store_epoch     (store_epoch),
      .store_configured(store_configured),
      .store_busy      (store_busy),
      .commit_pending  (commit_pending),
      .copy_line       (copy_line),
      .commit_access   (commit_access),
      .commits         (commits),
      .configured      (configured),
      .frame_epoch     (frame_epoch),
      .frame_configured(frame_configured)
  );

  // The model of commit n is the staging copy in its access cycle. Models n and n + 2 never
  // meet in the pipeline, so two values of the chosen register are kept, by the low bit of n.
  assign choice_staging = chosen(staging_nodes, staging_leaves, staging_bias);
  assign choice_active  = chosen(store_engine_nodes, store_score_leaves, store_score_bias);

  always_ff @(posedge clk) begin
    if (commit_access) begin
      models[!commits[0]] <= choice_staging;
    end
  end

  // candidate of the slot k cycles back is in stage k
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      line <= '0;
    end else begin
      line <= {line[LINE_LENGTH-1:1], slot, frame_configured, frame_epoch};
    end
  end

  // Ghost epoch tags of the groups, set by the store's own copy enables to the commit in
  // progress. Reset can stop a copy half way, so it drops every tag.
  always_comb begin
    group_copy = {bias_copy, leaf_copy, level_copy};
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      tag_valid <= '0;
      tag       <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (group_copy[group]) begin
          tag_valid[group] <= 1'b1;
          tag[group]       <= commits;
        end
      end
    end
  end

  // every candidate of a configured frame reads each group while it holds the frame's model
  always_comb begin
    if (rst_sync_n) begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (line[STAGE_LEVEL0+group].slot && line[STAGE_LEVEL0+group].configured) begin
          assert (tag_valid[group] && (tag[group] == line[STAGE_LEVEL0+group].epoch));
          if (choice_group[group]) begin
            assert (choice_active == models[line[STAGE_LEVEL0+group].epoch[0]]);
          end
        end
      end
    end
  end

  // Staging holds still while a commit is pending or copied. A group with a tag holds the model
  // of that commit. A group that the current commit has copied carries its epoch, and every
  // other group the epoch before, when there was one. These close the induction.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      copied_before <= 1'b0;
    end else if (commit_access) begin
      copied_before <= configured;
    end
  end

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      copied[group] = configured && (!store_busy ||
          (!commit_pending && ((copy_line >> (COPY_FIRST + group + 1)) != '0)));
    end
  end

  always_comb begin
    if (rst_sync_n) begin
      assert (configured || (tag_valid == '0));
      assert (!store_busy || (choice_staging == models[commits[0]]));
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (tag_valid[group] && choice_group[group]) begin
          assert (choice_active == models[tag[group][0]]);
        end
        if (copied[group]) begin
          assert (tag_valid[group] && (tag[group] == commits));
        end else if (configured) begin
          assert (tag_valid[group] == copied_before);
          assert (!tag_valid[group] || (tag[group] == commits - 1'b1));
        end
      end
    end
  end

  // reachability, a candidate that reads the model of the second commit
  always_comb begin
    if (rst_sync_n) begin
      cover (line[STAGE_LEVEL0].slot && line[STAGE_LEVEL0].configured &&
             (line[STAGE_LEVEL0].epoch == epoch_t'(2)));
    end
  end

endmodule

bind wv_bdt_top wv_bdt_commit_formal #(
    .NUM_TREES (NUM_TREES),
    .TREE_DEPTH(TREE_DEPTH)
) u_commit_formal (
    .clk(clk),
    .rst_n(rst_n),
    .rst_sync_n(rst_sync_n),
    .rx_valid(rx_valid),
    .rx_data(rx_data),
    .rx_running(u_frame_rx.running_x0),
    .rx_expect(u_frame_rx.expect_x0),
    .rx_start_max_index(u_frame_rx.start_max_index_x0),
    .rx_slot_x1(rx_slot_x1),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .staging_nodes(u_model_store.staging_nodes),
    .staging_leaves(u_model_store.staging_leaves),
    .staging_bias(u_model_store.staging_bias),
    .store_engine_nodes(store_engine_nodes),
    .store_score_leaves(store_score_leaves),
    .store_score_bias(store_score_bias),
    .level_copy(u_model_store.level_copy),
    .leaf_copy(u_model_store.leaf_copy),
    .bias_copy(u_model_store.bias_copy),
    .store_epoch(store_epoch),
    .store_configured(store_configured),
    .store_busy(store_ctrl_busy),
    .commit_pending(u_model_store.commit_pending),
    .copy_line(u_model_store.copy_line)
);
