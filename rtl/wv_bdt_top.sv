module wv_bdt_top
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_bdt_pkg::*;
#(
    parameter int unsigned NUM_TREES  = 16,
    parameter int unsigned TREE_DEPTH = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  rx_valid,
    input  logic [    DATA_W-1:0] rx_data,
    input  logic [SIDEBAND_W-1:0] rx_sideband,
    output logic                  tx_valid,
    output logic [    DATA_W-1:0] tx_data,
    output logic [SIDEBAND_W-1:0] tx_sideband,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr
);

  localparam int unsigned NUM_NODES = (1 << TREE_DEPTH) - 1;
  localparam int unsigned NUM_LEAVES = 1 << TREE_DEPTH;

  if (NUM_TREES < 1 || NUM_TREES > MAX_TREES) begin : g_trees_check
    $error("NUM_TREES must lie between 1 and %0d", MAX_TREES);
  end
  if (TREE_DEPTH < 1 || TREE_DEPTH > MAX_TREE_DEPTH) begin : g_depth_check
    $error("TREE_DEPTH must lie between 1 and %0d", MAX_TREE_DEPTH);
  end

  logic rst_sync_n;

  slot_t rx_slot_x1;
  frame_sums_t rx_features_sums;
  frame_end_t rx_framer_end_x1;
  rx_events_t rx_ctrl_events;

  tag_t features_engine_tag_l0;
  feature_t [NUM_FEATURES-1:0] features_engine_values_l0;

  tag_t engine_score_tag_lf;
  logic [NUM_TREES-1:0][TREE_DEPTH-1:0] engine_score_path_lf;

  tag_t score_framer_tag_res;
  result_t score_framer_result_res;

  node_t [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_NODES-1:0] store_engine_nodes;
  logic [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] store_score_leaves;
  logic [NUM_CLASSES-1:0][BIAS_W-1:0] store_score_bias;
  epoch_t store_epoch;
  logic store_configured;
  logic store_ctrl_busy;
  logic [BIAS_W-1:0] store_ctrl_rdata;

  logic ctrl_store_write;
  logic ctrl_store_commit;
  model_addr_t ctrl_store_addr;
  logic [BIAS_W-1:0] ctrl_store_wdata;
  logic [SIDEBAND_W-1:0] ctrl_rx_lane_id;
  logic [SIDEBAND_W-1:0] ctrl_framer_tx_lane_id;
  score_cfg_t ctrl_score_cfg;

  logic framer_ctrl_frame_out;
  logic framer_ctrl_passes_valid;
  logic [PASS_INC_W-1:0] framer_ctrl_jet_passes;
  logic [PASS_INC_W-1:0] framer_ctrl_eg_passes;

  // reset release
  wv_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // frame receiver
  wv_bdt_frame_rx u_frame_rx (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rx_valid        (rx_valid),
      .rx_data         (rx_data),
      .rx_sideband     (rx_sideband),
      .ctrl_rx_lane_id (ctrl_rx_lane_id),
      .rx_slot_x1      (rx_slot_x1),
      .rx_features_sums(rx_features_sums),
      .rx_framer_end_x1(rx_framer_end_x1),
      .rx_ctrl_events  (rx_ctrl_events)
  );

  // features
  wv_bdt_features u_features (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .rx_slot_x1               (rx_slot_x1),
      .rx_features_sums         (rx_features_sums),
      .features_engine_tag_l0   (features_engine_tag_l0),
      .features_engine_values_l0(features_engine_values_l0)
  );

  // tree levels
  wv_bdt_engine #(
      .NUM_TREES (NUM_TREES),
      .TREE_DEPTH(TREE_DEPTH)
  ) u_engine (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .features_engine_tag_l0   (features_engine_tag_l0),
      .features_engine_values_l0(features_engine_values_l0),
      .store_engine_nodes       (store_engine_nodes),
      .engine_score_tag_lf      (engine_score_tag_lf),
      .engine_score_path_lf     (engine_score_path_lf)
  );

  // leaf sum, pass and score
  wv_bdt_score #(
      .NUM_TREES (NUM_TREES),
      .TREE_DEPTH(TREE_DEPTH)
  ) u_score (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .engine_score_tag_lf    (engine_score_tag_lf),
      .engine_score_path_lf   (engine_score_path_lf),
      .store_score_leaves     (store_score_leaves),
      .store_score_bias       (store_score_bias),
      .ctrl_score_cfg         (ctrl_score_cfg),
      .score_framer_tag_res   (score_framer_tag_res),
      .score_framer_result_res(score_framer_result_res)
  );

  // staging and active model
  wv_bdt_model_store #(
      .NUM_TREES (NUM_TREES),
      .TREE_DEPTH(TREE_DEPTH)
  ) u_model_store (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .rx_slot_x1        (rx_slot_x1),
      .ctrl_store_write  (ctrl_store_write),
      .ctrl_store_commit (ctrl_store_commit),
      .ctrl_store_addr   (ctrl_store_addr),
      .ctrl_store_wdata  (ctrl_store_wdata),
      .store_ctrl_rdata  (store_ctrl_rdata),
      .store_ctrl_busy   (store_ctrl_busy),
      .store_epoch       (store_epoch),
      .store_configured  (store_configured),
      .store_engine_nodes(store_engine_nodes),
      .store_score_leaves(store_score_leaves),
      .store_score_bias  (store_score_bias)
  );

  // output frame
  wv_bdt_framer u_framer (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .rx_slot_x1              (rx_slot_x1),
      .rx_framer_end_x1        (rx_framer_end_x1),
      .store_epoch             (store_epoch),
      .store_configured        (store_configured),
      .score_framer_tag_res    (score_framer_tag_res),
      .score_framer_result_res (score_framer_result_res),
      .ctrl_framer_tx_lane_id  (ctrl_framer_tx_lane_id),
      .framer_ctrl_frame_out   (framer_ctrl_frame_out),
      .framer_ctrl_passes_valid(framer_ctrl_passes_valid),
      .framer_ctrl_jet_passes  (framer_ctrl_jet_passes),
      .framer_ctrl_eg_passes   (framer_ctrl_eg_passes),
      .tx_valid                (tx_valid),
      .tx_data                 (tx_data),
      .tx_sideband             (tx_sideband)
  );

  // registers and counters
  wv_bdt_ctrl #(
      .NUM_TREES (NUM_TREES),
      .TREE_DEPTH(TREE_DEPTH)
  ) u_ctrl (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .psel                    (psel),
      .penable                 (penable),
      .pwrite                  (pwrite),
      .paddr                   (paddr),
      .pwdata                  (pwdata),
      .prdata                  (prdata),
      .pready                  (pready),
      .pslverr                 (pslverr),
      .rx_ctrl_events          (rx_ctrl_events),
      .framer_ctrl_frame_out   (framer_ctrl_frame_out),
      .framer_ctrl_passes_valid(framer_ctrl_passes_valid),
      .framer_ctrl_jet_passes  (framer_ctrl_jet_passes),
      .framer_ctrl_eg_passes   (framer_ctrl_eg_passes),
      .store_ctrl_busy         (store_ctrl_busy),
      .store_epoch             (store_epoch),
      .store_configured        (store_configured),
      .store_ctrl_rdata        (store_ctrl_rdata),
      .ctrl_store_write        (ctrl_store_write),
      .ctrl_store_commit       (ctrl_store_commit),
      .ctrl_store_addr         (ctrl_store_addr),
      .ctrl_store_wdata        (ctrl_store_wdata),
      .ctrl_rx_lane_id         (ctrl_rx_lane_id),
      .ctrl_framer_tx_lane_id  (ctrl_framer_tx_lane_id),
      .ctrl_score_cfg          (ctrl_score_cfg)
  );

endmodule
