module wv_bdt_ctrl
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_pkg::EPOCH_W;
  import wv_bdt_pkg::*;
#(
    parameter  int unsigned NUM_TREES  = 16,
    parameter  int unsigned TREE_DEPTH = 4,
    localparam int unsigned NUM_NODES  = (1 << TREE_DEPTH) - 1,
    localparam int unsigned NUM_LEAVES = 1 << TREE_DEPTH
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    input  logic        [APB_ADDR_W-1:0] paddr,
    input  logic        [APB_DATA_W-1:0] pwdata,
    output logic        [APB_DATA_W-1:0] prdata,
    output logic                         pready,
    output logic                         pslverr,
    input  rx_events_t                   rx_ctrl_events,
    input  logic                         framer_ctrl_frame_out,
    input  logic                         framer_ctrl_passes_valid,
    input  logic        [PASS_INC_W-1:0] framer_ctrl_jet_passes,
    input  logic        [PASS_INC_W-1:0] framer_ctrl_eg_passes,
    input  logic                         store_ctrl_busy,
    input  epoch_t                       store_epoch,
    input  logic                         store_configured,
    input  logic        [    BIAS_W-1:0] store_ctrl_rdata,
    output logic                         ctrl_store_write,
    output logic                         ctrl_store_commit,
    output model_addr_t                  ctrl_store_addr,
    output logic        [    BIAS_W-1:0] ctrl_store_wdata,
    output logic        [SIDEBAND_W-1:0] ctrl_rx_lane_id,
    output logic        [SIDEBAND_W-1:0] ctrl_framer_tx_lane_id,
    output score_cfg_t                   ctrl_score_cfg
);

  // model window address fields
  localparam int unsigned MODEL_CLASS_LSB = $clog2(MODEL_CLASS_STRIDE);
  localparam int unsigned MODEL_CLASS_W = APB_ADDR_W - MODEL_CLASS_LSB;
  localparam int unsigned MODEL_TREE_LSB = $clog2(MODEL_TREE_STRIDE);
  localparam int unsigned MODEL_LEAF_BIT = $clog2(MODEL_LEAF_OFFSET);
  localparam int unsigned MODEL_INDEX_LSB = 2;
  localparam int unsigned BIAS_CLASS_BIT = $clog2(ADDR_EG_BIAS - ADDR_JET_BIAS);
  localparam logic [MODEL_CLASS_W-1:0] MODEL_CLASS_BASE =
      ADDR_MODEL_BASE[APB_ADDR_W-1:MODEL_CLASS_LSB];

  // BUILD value
  localparam int unsigned BUILD_TREES_W = 5;
  localparam int unsigned BUILD_DEPTH_W = 3;
  localparam int unsigned BUILD_LATENCY_W = 8;
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE =
      (APB_DATA_W'(BUILD_TREES_W'(NUM_TREES)) << BUILD_TREES_LSB) |
      (APB_DATA_W'(BUILD_DEPTH_W'(TREE_DEPTH)) << BUILD_DEPTH_LSB) |
      (APB_DATA_W'(BUILD_LATENCY_W'(LATENCY)) << BUILD_LATENCY_LSB);

  typedef struct packed {
    logic ctrl;
    logic rx_lane_id;
    logic tx_lane_id;
    logic jet_pass_thr;
    logic eg_pass_thr;
    logic jet_shift;
    logic eg_shift;
    logic model;
  } write_select_t;

  logic                                 apb_accept_s0;
  logic                                 apb_aligned_s0;
  logic          [   MODEL_CLASS_W-1:0] apb_model_class_s0;
  logic                                 apb_in_window_s0;
  logic                                 apb_window_s0;
  logic                                 apb_leaf_s0;
  logic                                 apb_bias_s0;
  logic                                 apb_range_error_s0;
  logic                                 apb_read_only_s0;
  write_select_t                        apb_select_s0;
  logic                                 apb_error_s0;
  logic                                 apb_commit_wait_s0;
  logic          [      APB_DATA_W-1:0] apb_status_s0;
  logic          [      APB_DATA_W-1:0] apb_register_rdata_s0;
  logic                                 apb_model_read_s0;
  logic          [      APB_DATA_W-1:0] apb_rdata_s0;

  logic                                 apb_accepted_s1;
  logic                                 apb_ready_s1;
  logic                                 apb_commit_wait_s1;
  write_select_t                        apb_write_select_s1;
  logic          [      APB_DATA_W-1:0] apb_rdata_s1;

  logic                                 apb_write_fire;
  logic                                 apb_ctrl_write;
  logic                                 apb_counters_clear;
  logic          [APB_DATA_W-1:SCORE_W] pwdata_unused;

  logic          [   FRAME_COUNT_W-1:0] counters_apb_frames_in;
  logic          [   FRAME_COUNT_W-1:0] counters_apb_frames_out;
  logic          [   EVENT_COUNT_W-1:0] counters_apb_crc_err;
  logic          [   EVENT_COUNT_W-1:0] counters_apb_framing_err;
  logic          [   EVENT_COUNT_W-1:0] counters_apb_strays;
  logic          [   EVENT_COUNT_W-1:0] counters_apb_lost;
  logic          [    PASS_COUNT_W-1:0] counters_apb_jet_passes;
  logic          [    PASS_COUNT_W-1:0] counters_apb_eg_passes;

  // address decode in the setup cycle
  assign apb_aligned_s0 = paddr[1:0] == 2'b00;
  assign apb_model_class_s0 = paddr[APB_ADDR_W-1:MODEL_CLASS_LSB] - MODEL_CLASS_BASE;
  assign apb_in_window_s0 = apb_model_class_s0 < MODEL_CLASS_W'(NUM_CLASSES);
  assign apb_window_s0 = apb_aligned_s0 && apb_in_window_s0;
  assign apb_leaf_s0 = paddr[MODEL_LEAF_BIT];
  assign apb_bias_s0 = paddr == ADDR_JET_BIAS || paddr == ADDR_EG_BIAS;

  // The staging read mux is steered by address bits alone, with no full-address compare in
  // front of it. Outside the model window it returns a bias, which is discarded unless the
  // address is a bias register.
  always_comb begin
    ctrl_store_addr.kind  = MODEL_BIAS;
    ctrl_store_addr.eg    = paddr[BIAS_CLASS_BIT];
    ctrl_store_addr.tree  = paddr[MODEL_CLASS_LSB-1:MODEL_TREE_LSB];
    ctrl_store_addr.index = paddr[MODEL_LEAF_BIT-1:MODEL_INDEX_LSB];
    if (apb_in_window_s0) begin
      ctrl_store_addr.kind = apb_leaf_s0 ? MODEL_LEAF : MODEL_NODE;
      ctrl_store_addr.eg   = apb_model_class_s0[0];
    end
  end

  assign apb_range_error_s0 = 32'(ctrl_store_addr.tree) >= NUM_TREES ||
      32'(ctrl_store_addr.index) >= (apb_leaf_s0 ? NUM_LEAVES : NUM_NODES);

  assign apb_select_s0 = '{
          ctrl: paddr == ADDR_CTRL,
          rx_lane_id: paddr == ADDR_RX_LANE_ID,
          tx_lane_id: paddr == ADDR_TX_LANE_ID,
          jet_pass_thr: paddr == ADDR_JET_PASS_THR,
          eg_pass_thr: paddr == ADDR_EG_PASS_THR,
          jet_shift: paddr == ADDR_JET_SHIFT,
          eg_shift: paddr == ADDR_EG_SHIFT,
          model: (apb_window_s0 && !apb_range_error_s0) || apb_bias_s0
      };

  assign apb_read_only_s0 = paddr == ADDR_ID || paddr == ADDR_BUILD || paddr == ADDR_STATUS ||
      paddr == ADDR_FRAMES_IN || paddr == ADDR_FRAMES_OUT || paddr == ADDR_CRC_ERR ||
      paddr == ADDR_FRAMING_ERR || paddr == ADDR_STRAYS || paddr == ADDR_LOST_FRAMES ||
      paddr == ADDR_JET_PASSES || paddr == ADDR_EG_PASSES;

  assign apb_error_s0 = !(apb_read_only_s0 || (|apb_select_s0));

  // read mux
  always_comb begin
    apb_status_s0 = '0;
    apb_status_s0[STATUS_EPOCH_LSB+:EPOCH_W] = store_epoch;
    apb_status_s0[STATUS_PENDING_BIT] = store_ctrl_busy;
    apb_status_s0[STATUS_CONFIGURED_BIT] = store_configured;
  end

  always_comb begin
    apb_register_rdata_s0 = '0;
    if (!pwrite) begin
      case (paddr)
        ADDR_ID: apb_register_rdata_s0 = ID_VALUE;
        ADDR_BUILD: apb_register_rdata_s0 = BUILD_VALUE;
        ADDR_STATUS: apb_register_rdata_s0 = apb_status_s0;
        ADDR_RX_LANE_ID: apb_register_rdata_s0 = APB_DATA_W'(ctrl_rx_lane_id);
        ADDR_TX_LANE_ID: apb_register_rdata_s0 = APB_DATA_W'(ctrl_framer_tx_lane_id);
        ADDR_JET_PASS_THR: apb_register_rdata_s0 = APB_DATA_W'(ctrl_score_cfg.pass_thr[CLASS_JET]);
        ADDR_EG_PASS_THR: apb_register_rdata_s0 = APB_DATA_W'(ctrl_score_cfg.pass_thr[CLASS_EG]);
        ADDR_JET_SHIFT: apb_register_rdata_s0 = APB_DATA_W'(ctrl_score_cfg.shift[CLASS_JET]);
        ADDR_EG_SHIFT: apb_register_rdata_s0 = APB_DATA_W'(ctrl_score_cfg.shift[CLASS_EG]);
        ADDR_FRAMES_IN: apb_register_rdata_s0 = counters_apb_frames_in;
        ADDR_FRAMES_OUT: apb_register_rdata_s0 = counters_apb_frames_out;
        ADDR_CRC_ERR: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_crc_err);
        ADDR_FRAMING_ERR: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_framing_err);
        ADDR_STRAYS: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_strays);
        ADDR_LOST_FRAMES: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_lost);
        ADDR_JET_PASSES: apb_register_rdata_s0 = counters_apb_jet_passes;
        ADDR_EG_PASSES: apb_register_rdata_s0 = counters_apb_eg_passes;
        default: apb_register_rdata_s0 = '0;
      endcase
    end
  end

  // the store's word joins last, because it arrives late
  assign apb_model_read_s0 = apb_select_s0.model && !pwrite;
  assign apb_rdata_s0 = apb_register_rdata_s0 |
      (apb_model_read_s0 ? APB_DATA_W'(store_ctrl_rdata) : '0);

  // model writes and commit requests wait for the copy while a commit is pending
  assign apb_commit_wait_s0 = pwrite && (apb_select_s0.model ||
      (apb_select_s0.ctrl && pwdata[CTRL_COMMIT_BIT]));

  // transfer handshake
  // A transfer that was open when reset ended takes its next cycle as the setup.
  assign apb_accept_s0 = psel && !apb_accepted_s1;
  assign apb_write_fire = psel && penable && pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_accepted_s1    <= 1'b0;
      apb_ready_s1       <= 1'b0;
      apb_commit_wait_s1 <= 1'b0;
      pslverr            <= 1'b0;
    end else if (apb_accept_s0) begin
      apb_accepted_s1    <= 1'b1;
      apb_ready_s1       <= !apb_commit_wait_s0;
      apb_commit_wait_s1 <= apb_commit_wait_s0;
      pslverr            <= apb_error_s0;
    end else if (!psel || apb_write_fire) begin
      apb_accepted_s1    <= 1'b0;
      apb_ready_s1       <= 1'b0;
      apb_commit_wait_s1 <= 1'b0;
      pslverr            <= 1'b0;
    end
  end

  // a held write completes in the first cycle after the last copy of the commit
  assign pready = apb_ready_s1 || (apb_commit_wait_s1 && !store_ctrl_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_write_select_s1 <= '0;
    end else if (apb_accept_s0) begin
      apb_write_select_s1 <= (pwrite && !apb_error_s0) ? apb_select_s0 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_accept_s0) begin
      apb_rdata_s1 <= apb_rdata_s0;
    end
  end

  assign prdata = apb_rdata_s1;

  // write strobes in the access cycle
  assign apb_ctrl_write = apb_write_fire && apb_write_select_s1.ctrl;
  assign apb_counters_clear = apb_ctrl_write && pwdata[CTRL_COUNT_CLEAR_BIT];

  assign ctrl_store_write = apb_write_fire && apb_write_select_s1.model;
  assign ctrl_store_commit = apb_ctrl_write && pwdata[CTRL_COMMIT_BIT];
  assign ctrl_store_wdata = pwdata[BIAS_W-1:0];
  assign pwdata_unused = pwdata[APB_DATA_W-1:SCORE_W];

  // software registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_rx_lane_id <= RX_LANE_ID_RESET;
    end else if (apb_write_fire && apb_write_select_s1.rx_lane_id) begin
      ctrl_rx_lane_id <= pwdata[SIDEBAND_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_framer_tx_lane_id <= TX_LANE_ID_RESET;
    end else if (apb_write_fire && apb_write_select_s1.tx_lane_id) begin
      ctrl_framer_tx_lane_id <= pwdata[SIDEBAND_W-1:0];
    end
  end

  // pass thresholds and score shifts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_score_cfg <= '0;
    end else begin
      if (apb_write_fire && apb_write_select_s1.jet_pass_thr) begin
        ctrl_score_cfg.pass_thr[CLASS_JET] <= pwdata[SCORE_W-1:0];
      end
      if (apb_write_fire && apb_write_select_s1.eg_pass_thr) begin
        ctrl_score_cfg.pass_thr[CLASS_EG] <= pwdata[SCORE_W-1:0];
      end
      if (apb_write_fire && apb_write_select_s1.jet_shift) begin
        ctrl_score_cfg.shift[CLASS_JET] <= pwdata[SHIFT_W-1:0];
      end
      if (apb_write_fire && apb_write_select_s1.eg_shift) begin
        ctrl_score_cfg.shift[CLASS_EG] <= pwdata[SHIFT_W-1:0];
      end
    end
  end

  // counters
  wv_bdt_counters u_counters (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_counters_clear      (apb_counters_clear),
      .rx_ctrl_events          (rx_ctrl_events),
      .framer_ctrl_frame_out   (framer_ctrl_frame_out),
      .framer_ctrl_passes_valid(framer_ctrl_passes_valid),
      .framer_ctrl_jet_passes  (framer_ctrl_jet_passes),
      .framer_ctrl_eg_passes   (framer_ctrl_eg_passes),
      .counters_apb_frames_in  (counters_apb_frames_in),
      .counters_apb_frames_out (counters_apb_frames_out),
      .counters_apb_crc_err    (counters_apb_crc_err),
      .counters_apb_framing_err(counters_apb_framing_err),
      .counters_apb_strays     (counters_apb_strays),
      .counters_apb_lost       (counters_apb_lost),
      .counters_apb_jet_passes (counters_apb_jet_passes),
      .counters_apb_eg_passes  (counters_apb_eg_passes)
  );

endmodule
