module wv_bdt_model_store_checker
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
    input logic store_ctrl_busy,
    input epoch_t store_epoch,
    input logic store_configured,
    input logic commit_with_frame,
    input logic commit_at_once,
    input logic commit_take,
    input node_t [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_NODES-1:0] staging_nodes,
    input logic [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] staging_leaves,
    input logic [NUM_CLASSES-1:0][BIAS_W-1:0] staging_bias,
    input node_t [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_NODES-1:0] store_engine_nodes,
    input logic [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] store_score_leaves,
    input logic [NUM_CLASSES-1:0][BIAS_W-1:0] store_score_bias
);

  // Keep this checker out of line. Verilator would otherwise inline it into the bench's
  // largest evaluation functions, which then compile noticeably slower.
  /*verilator no_inline_module*/

  // cycles from a take with a frame (u) to the end of each copy
  localparam int unsigned LEVEL0_DELAY = STAGE_LEVEL0 - STAGE_RX - 1;
  localparam int unsigned LEAF_DELAY = LEVEL0_DELAY + TREE_DEPTH;
  localparam int unsigned BIAS_DELAY = LEAF_DELAY + 1;

  // input register cycles without a frame slot before an at-once take, the current one excluded
  localparam int unsigned QUIET_FULL = stage_score(TREE_DEPTH) - 1;

  // The longest pending commit is written just after a frame's first slot, and the next frame
  // starts in the last cycle before the at-once window would close: e - w = 2 * TREE_DEPTH + 28.
  localparam int unsigned MAX_BUSY = 2 * TREE_DEPTH + 28;

  logic        commit_open;
  logic        frame_first;
  logic        quiet;
  int unsigned quiet_cycles;
  int unsigned busy_cycles;
  int unsigned settled_cycles;
  logic        settled;

  // own view of the commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_open <= 1'b0;
    end else if (ctrl_store_commit) begin
      commit_open <= 1'b1;
    end else if (commit_take) begin
      commit_open <= 1'b0;
    end
  end

  // reset empties the pipeline, so the count starts full
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_cycles <= QUIET_FULL;
    end else if (rx_slot_x1.in_frame) begin
      quiet_cycles <= 0;
    end else if (quiet_cycles < QUIET_FULL) begin
      quiet_cycles <= quiet_cycles + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles <= 0;
    end else if (!store_ctrl_busy) begin
      busy_cycles <= 0;
    end else if (busy_cycles < MAX_BUSY) begin
      busy_cycles <= busy_cycles + 1;
    end
  end

  // $past reaches back before reset for the first cycles after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_cycles <= 0;
    end else if (settled_cycles <= BIAS_DELAY) begin
      settled_cycles <= settled_cycles + 1;
    end
  end

  assign settled = settled_cycles > BIAS_DELAY;

  assign frame_first = rx_slot_x1.in_frame && rx_slot_x1.first;
  assign quiet = !rx_slot_x1.in_frame && quiet_cycles == QUIET_FULL;

  // commit take
  a_take_open :
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |-> commit_open);

  a_take_first_chance :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_open && (frame_first || quiet) |-> commit_take);

  a_take_with_frame :
  assert property (@(posedge clk) disable iff (!rst_n) commit_with_frame |-> frame_first);

  a_take_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) commit_at_once |-> quiet);

  a_take_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit_with_frame && commit_at_once));

  // pending window
  a_commit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_store_commit |-> !store_ctrl_busy);

  a_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_store_write |-> !store_ctrl_busy);

  a_busy_from_commit :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_store_commit |=> store_ctrl_busy);

  // Copy cycles come from $past of the take, not from a delay line in this checker, because a
  // register of this checker in the antecedent of |=> was read after the edge by Verilator.
  a_busy_to_last_copy :
  assert property (@(posedge clk) disable iff (!rst_n) settled && store_ctrl_busy && !commit_at_once && !$past(
      commit_with_frame, BIAS_DELAY
  ) |=> store_ctrl_busy);

  a_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_n) settled && (commit_at_once || $past(
      commit_with_frame, BIAS_DELAY
  )) |=> !store_ctrl_busy);

  a_busy_rises_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !store_ctrl_busy && !ctrl_store_commit |=> !store_ctrl_busy);

  a_busy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) store_ctrl_busy |-> busy_cycles < MAX_BUSY);

  // epoch and configured bit
  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |=> store_epoch == $past(
      store_epoch
  ) + 1'b1);

  a_epoch_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_take |=> store_epoch == $past(
      store_epoch
  ));

  a_configured_set :
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |=> store_configured);

  a_configured_kept :
  assert property (@(posedge clk) disable iff (!rst_n) store_configured |=> store_configured);

  a_configured_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_take |=> store_configured == $past(
      store_configured
  ));

  // active nodes change only in the copy cycle of their level
  for (genvar level = 0; level < TREE_DEPTH; level++) begin : g_level
    localparam int unsigned FIRST = (1 << level) - 1;
    localparam int unsigned WIDTH = 1 << level;

    logic [NUM_CLASSES-1:0][NUM_TREES-1:0][WIDTH-1:0][NODE_W-1:0] active_level;
    logic [NUM_CLASSES-1:0][NUM_TREES-1:0][WIDTH-1:0][NODE_W-1:0] staged_level;

    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      for (genvar tree = 0; tree < NUM_TREES; tree++) begin : g_tree
        for (genvar position = 0; position < WIDTH; position++) begin : g_node
          assign active_level[class_index][tree][position] =
              store_engine_nodes[class_index][tree][FIRST+position];
          assign staged_level[class_index][tree][position] =
              staging_nodes[class_index][tree][FIRST+position];
        end
      end
    end

    a_level_stable :
    assert property (@(posedge clk) disable iff (!rst_n) settled && !commit_at_once && !$past(
        commit_with_frame, LEVEL0_DELAY + level
    ) |=> active_level === $past(
        active_level
    ));

    a_level_copied :
    assert property (@(posedge clk) disable iff (!rst_n) settled && (commit_at_once || $past(
        commit_with_frame, LEVEL0_DELAY + level
    )) |=> active_level === $past(
        staged_level
    ));
  end

  // leaves and biases
  a_leaves_stable :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !commit_at_once && !$past(
      commit_with_frame, LEAF_DELAY
  ) |=> store_score_leaves === $past(
      store_score_leaves
  ));

  a_leaves_copied :
  assert property (@(posedge clk) disable iff (!rst_n) settled && (commit_at_once || $past(
      commit_with_frame, LEAF_DELAY
  )) |=> store_score_leaves === $past(
      staging_leaves
  ));

  a_bias_stable :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !commit_at_once && !$past(
      commit_with_frame, BIAS_DELAY
  ) |=> store_score_bias === $past(
      store_score_bias
  ));

  a_bias_copied :
  assert property (@(posedge clk) disable iff (!rst_n) settled && (commit_at_once || $past(
      commit_with_frame, BIAS_DELAY
  )) |=> store_score_bias === $past(
      staging_bias
  ));

  // the whole model is in use after the last copy
  a_model_complete :
  assert property (@(posedge clk) disable iff (!rst_n) settled && (commit_at_once || $past(
      commit_with_frame, BIAS_DELAY
  )) |=> store_engine_nodes === staging_nodes && store_score_leaves === staging_leaves &&
      store_score_bias === staging_bias);

endmodule

bind wv_bdt_model_store wv_bdt_model_store_checker #(
    .NUM_TREES (NUM_TREES),
    .TREE_DEPTH(TREE_DEPTH)
) u_model_store_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .rx_slot_x1        (rx_slot_x1),
    .ctrl_store_write  (ctrl_store_write),
    .ctrl_store_commit (ctrl_store_commit),
    .store_ctrl_busy   (store_ctrl_busy),
    .store_epoch       (store_epoch),
    .store_configured  (store_configured),
    .commit_with_frame (commit_with_frame),
    .commit_at_once    (commit_at_once),
    .commit_take       (commit_take),
    .staging_nodes     (staging_nodes),
    .staging_leaves    (staging_leaves),
    .staging_bias      (staging_bias),
    .store_engine_nodes(store_engine_nodes),
    .store_score_leaves(store_score_leaves),
    .store_score_bias  (store_score_bias)
);
