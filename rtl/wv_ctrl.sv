module wv_ctrl
  import wv_pkg::*;
#(
    parameter bit EG_EN  = 1'b1,
    parameter bit SPY_EN = 1'b1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic         [   APB_ADDR_W-1:0] paddr,
    input  logic         [   APB_DATA_W-1:0] pwdata,
    output logic         [   APB_DATA_W-1:0] prdata,
    output logic                             pready,
    output logic                             pslverr,
    input  align_state_e                     rx_ctrl_state,
    input  logic         [    NUM_LANES-1:0] rx_ctrl_in_sync,
    input  lane_events_t [    NUM_LANES-1:0] rx_ctrl_lane_events,
    input  logic                             rx_ctrl_adopt,
    input  logic                             rx_ctrl_stretch,
    output logic         [    NUM_LANES-1:0] ctrl_rx_lane_en,
    output logic                             ctrl_rx_realign,
    output logic                             ctrl_solver_stage_write,
    output logic         [TOWER_INDEX_W-1:0] ctrl_solver_stage_tower,
    output stage_word_e                      ctrl_solver_stage_word,
    output logic         [   APB_DATA_W-1:0] ctrl_solver_stage_wdata,
    output logic         [TOWER_INDEX_W-1:0] ctrl_solver_stage_read_tower,
    output stage_word_e                      ctrl_solver_stage_read_word,
    output logic                             ctrl_solver_commit,
    input  logic         [   APB_DATA_W-1:0] solver_ctrl_stage_rdata,
    input  logic                             solver_ctrl_pending,
    input  logic                             solver_ctrl_copy,
    input  logic         [      EPOCH_W-1:0] solver_ctrl_epoch,
    input  logic                             solver_ctrl_configured,
    output thresholds_t                      ctrl_cand_thresholds,
    output logic         [              3:0] ctrl_framer_tx_lane_id,
    input  logic                             framer_ctrl_frame_sent,
    output logic                             ctrl_spy_arm,
    output logic         [    SPY_SRC_W-1:0] ctrl_spy_source,
    output logic         [              2:0] ctrl_spy_frames,
    output logic                             ctrl_spy_read,
    output logic         [   SPY_ADDR_W-1:0] ctrl_spy_read_addr,
    input  logic                             spy_ctrl_busy,
    input  logic                             spy_ctrl_done,
    input  lane_word_t                       spy_ctrl_rdata
);

  // register fields
  localparam int unsigned CTRL_REALIGN = 8;
  localparam int unsigned CTRL_COMMIT = 9;
  localparam int unsigned CTRL_COUNT_CLEAR = 10;
  localparam int unsigned SPY_CTRL_ARM = 8;
  localparam logic [1:0] WORD_OFFSET_NONE = 2'd3;

  typedef struct packed {
    logic ctrl;
    logic tx_lane_id;
    logic jet_thr;
    logic eg_thr;
    logic em_cut;
    logic iso_thr;
    logic ht_thr;
    logic spy_ctrl;
    logic staging;
  } write_select_t;

  logic                                                      apb_accept_s0;
  logic                                                      apb_aligned_s0;
  logic          [               1:0]                        apb_word_s0;
  logic                                                      apb_lane_count_s0;
  logic                                                      apb_staging_s0;
  logic                                                      apb_spy_s0;
  logic                                                      apb_read_only_s0;
  write_select_t                                             apb_select_s0;
  logic                                                      apb_error_s0;
  logic                                                      apb_commit_wait_s0;
  logic          [    APB_DATA_W-1:0]                        apb_rdata_s0;

  logic                                                      apb_accepted_s1;
  logic                                                      apb_ready_s1;
  logic                                                      apb_commit_wait_s1;
  write_select_t                                             apb_write_select_s1;
  logic          [    APB_DATA_W-1:0]                        apb_rdata_s1;
  logic                                                      apb_spy_read_s1;
  logic          [               1:0]                        apb_spy_slice_s1;
  logic          [    APB_DATA_W-1:0]                        apb_spy_rdata_s1;

  logic                                                      apb_write_fire;
  logic                                                      apb_ctrl_write;
  logic                                                      apb_commit_request;
  logic                                                      apb_counters_clear;
  logic                                                      commit_defer_s1;
  logic                                                      commit_pending;

  logic          [     NUM_LANES-1:0][3:0][LANE_COUNT_W-1:0] counters_apb_lane;
  logic          [ FRAME_COUNT_W-1:0]                        counters_apb_frames_sent;
  logic          [GLOBAL_COUNT_W-1:0]                        counters_apb_adoptions;
  logic          [GLOBAL_COUNT_W-1:0]                        counters_apb_stretches;

  // address decode in the setup cycle
  assign apb_aligned_s0 = paddr[1:0] == 2'b00;
  assign apb_word_s0 = paddr[3:2];
  assign apb_lane_count_s0 = apb_aligned_s0 &&
      paddr[APB_ADDR_W-1:7] == ADDR_LANE_COUNT_BASE[APB_ADDR_W-1:7];
  assign apb_staging_s0 = apb_aligned_s0 && apb_word_s0 != WORD_OFFSET_NONE &&
      paddr[APB_ADDR_W-1:12] == ADDR_STAGING_BASE[APB_ADDR_W-1:12];
  assign apb_spy_s0 = SPY_EN && apb_aligned_s0 && apb_word_s0 != WORD_OFFSET_NONE &&
      paddr[APB_ADDR_W-1:11] == ADDR_SPY_BASE[APB_ADDR_W-1:11];

  assign apb_select_s0 = '{
          ctrl: paddr == ADDR_CTRL,
          tx_lane_id: paddr == ADDR_TX_LANE_ID,
          jet_thr: paddr == ADDR_JET_THR,
          eg_thr: paddr == ADDR_EG_THR,
          em_cut: paddr == ADDR_EM_CUT,
          iso_thr: paddr == ADDR_ISO_THR,
          ht_thr: paddr == ADDR_HT_THR,
          spy_ctrl: SPY_EN && paddr == ADDR_SPY_CTRL,
          staging: apb_staging_s0
      };

  assign apb_read_only_s0 = paddr == ADDR_ID || paddr == ADDR_BUILD || paddr == ADDR_STATUS ||
      paddr == ADDR_FRAMES_SENT || paddr == ADDR_ADOPTIONS || paddr == ADDR_STRETCHES ||
      apb_lane_count_s0 || apb_spy_s0;

  // the spy ram has one port, so a read during a capture is refused
  assign apb_error_s0 = !(apb_read_only_s0 || (|apb_select_s0)) ||
      (apb_spy_s0 && !pwrite && spy_ctrl_busy);

  // read mux
  always_comb begin
    apb_rdata_s0 = '0;
    if (apb_lane_count_s0) begin
      apb_rdata_s0 = APB_DATA_W'(counters_apb_lane[paddr[6:4]][apb_word_s0]);
    end else if (apb_staging_s0) begin
      apb_rdata_s0 = solver_ctrl_stage_rdata;
    end else begin
      case (paddr)
        ADDR_ID: apb_rdata_s0 = ID_VALUE;
        ADDR_BUILD: apb_rdata_s0 = {16'h0, 8'(LATENCY), 6'h0, SPY_EN, EG_EN};
        ADDR_CTRL: apb_rdata_s0 = APB_DATA_W'(ctrl_rx_lane_en);
        ADDR_STATUS:
        apb_rdata_s0 = {
          6'h0,
          solver_ctrl_configured,
          commit_pending,
          solver_ctrl_epoch,
          rx_ctrl_in_sync,
          6'h0,
          rx_ctrl_state
        };
        ADDR_TX_LANE_ID: apb_rdata_s0 = APB_DATA_W'(ctrl_framer_tx_lane_id);
        ADDR_JET_THR: apb_rdata_s0 = APB_DATA_W'(ctrl_cand_thresholds.jet);
        ADDR_EG_THR: apb_rdata_s0 = APB_DATA_W'(ctrl_cand_thresholds.eg);
        ADDR_EM_CUT: apb_rdata_s0 = APB_DATA_W'(ctrl_cand_thresholds.em_t);
        ADDR_ISO_THR: apb_rdata_s0 = APB_DATA_W'(ctrl_cand_thresholds.iso);
        ADDR_HT_THR: apb_rdata_s0 = APB_DATA_W'(ctrl_cand_thresholds.ht);
        ADDR_FRAMES_SENT: apb_rdata_s0 = counters_apb_frames_sent;
        ADDR_ADOPTIONS: apb_rdata_s0 = APB_DATA_W'(counters_apb_adoptions);
        ADDR_STRETCHES: apb_rdata_s0 = APB_DATA_W'(counters_apb_stretches);
        ADDR_SPY_CTRL:
        apb_rdata_s0 = {
          14'h0, spy_ctrl_done, spy_ctrl_busy, 9'h0, ctrl_spy_frames, ctrl_spy_source
        };
        default: apb_rdata_s0 = '0;
      endcase
    end
  end

  // a deferred commit reaches the solver one cycle after its transfer
  assign commit_pending = solver_ctrl_pending || commit_defer_s1;

  // staging writes and commit requests wait for the copy while a commit is pending
  assign apb_commit_wait_s0 = pwrite && !apb_error_s0 &&
      (apb_staging_s0 || (apb_select_s0.ctrl && pwdata[CTRL_COMMIT]));

  // transfer handshake
  // An access cycle whose setup was not seen, because it fell in reset, is taken as the setup.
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

  // A write that can wait for a commit takes pready from the copy of its own cycle, not from a
  // registered prediction, because the aligner can enter run in that cycle and move the copy to row
  // 15. The path starts at solver and receiver registers.
  assign pready = apb_ready_s1 || (apb_commit_wait_s1 && (!commit_pending || solver_ctrl_copy));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_write_select_s1 <= '0;
      apb_spy_read_s1     <= 1'b0;
    end else if (apb_accept_s0) begin
      apb_write_select_s1 <= (pwrite && !apb_error_s0) ? apb_select_s0 : '0;
      apb_spy_read_s1     <= !pwrite && !apb_error_s0 && apb_spy_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_accept_s0) begin
      apb_rdata_s1     <= (pwrite || apb_error_s0) ? '0 : apb_rdata_s0;
      apb_spy_slice_s1 <= apb_word_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_accept_s0 && apb_staging_s0) begin
      ctrl_solver_stage_tower <= {paddr[11:8], paddr[7:4]};
      ctrl_solver_stage_word  <= stage_word_e'(apb_word_s0);
    end
  end

  // read data, the spy window straight from its ram
  always_comb begin
    case (apb_spy_slice_s1)
      2'd0: apb_spy_rdata_s1 = spy_ctrl_rdata.data[31:0];
      2'd1: apb_spy_rdata_s1 = spy_ctrl_rdata.data[63:32];
      default: apb_spy_rdata_s1 = APB_DATA_W'(spy_ctrl_rdata.sideband);
    endcase
  end

  assign prdata = apb_spy_read_s1 ? apb_spy_rdata_s1 : apb_rdata_s1;

  // write strobes in the access cycle
  assign apb_ctrl_write = apb_write_fire && apb_write_select_s1.ctrl;
  assign apb_commit_request = apb_ctrl_write && pwdata[CTRL_COMMIT];
  assign apb_counters_clear = apb_ctrl_write && pwdata[CTRL_COUNT_CLEAR];

  assign ctrl_rx_realign = apb_ctrl_write && pwdata[CTRL_REALIGN];
  assign ctrl_solver_stage_write = apb_write_fire && apb_write_select_s1.staging;
  assign ctrl_solver_stage_wdata = pwdata;
  assign ctrl_solver_stage_read_tower = {paddr[11:8], paddr[7:4]};
  assign ctrl_solver_stage_read_word = stage_word_e'(apb_word_s0);

  // commit, deferred when it completes in the copy cycle
  assign ctrl_solver_commit = (apb_commit_request && !solver_ctrl_pending) || commit_defer_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_defer_s1 <= 1'b0;
    end else begin
      commit_defer_s1 <= apb_commit_request && solver_ctrl_pending;
    end
  end

  // software registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_rx_lane_en <= LANE_EN_RESET;
    end else if (apb_ctrl_write) begin
      ctrl_rx_lane_en <= pwdata[NUM_LANES-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_framer_tx_lane_id <= TX_LANE_ID_RESET;
    end else if (apb_write_fire && apb_write_select_s1.tx_lane_id) begin
      ctrl_framer_tx_lane_id <= pwdata[3:0];
    end
  end

  // thresholds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_cand_thresholds <= '{
          jet: JET_THR_RESET,
          eg: EG_THR_RESET,
          em_t: EM_CUT_RESET,
          iso: ISO_THR_RESET,
          ht: HT_THR_RESET
      };
    end else begin
      if (apb_write_fire && apb_write_select_s1.jet_thr) begin
        ctrl_cand_thresholds.jet <= pwdata[J_W-1:0];
      end
      if (apb_write_fire && apb_write_select_s1.eg_thr) begin
        ctrl_cand_thresholds.eg <= pwdata[G_W-1:0];
      end
      if (apb_write_fire && apb_write_select_s1.em_cut) begin
        ctrl_cand_thresholds.em_t <= pwdata[EM_T_W-1:0];
      end
      if (apb_write_fire && apb_write_select_s1.iso_thr) begin
        ctrl_cand_thresholds.iso <= pwdata[J_W-1:0];
      end
      if (apb_write_fire && apb_write_select_s1.ht_thr) begin
        ctrl_cand_thresholds.ht <= pwdata[J_W-1:0];
      end
    end
  end

  // spy control
  if (SPY_EN) begin : g_spy
    logic apb_spy_ctrl_write;

    assign apb_spy_ctrl_write = apb_write_fire && apb_write_select_s1.spy_ctrl;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctrl_spy_source <= '0;
        ctrl_spy_frames <= '0;
      end else if (apb_spy_ctrl_write) begin
        ctrl_spy_source <= pwdata[SPY_SRC_W-1:0];
        ctrl_spy_frames <= pwdata[6:4];
      end
    end

    assign ctrl_spy_arm  = apb_spy_ctrl_write && pwdata[SPY_CTRL_ARM];
    assign ctrl_spy_read = apb_accept_s0 && !pwrite && apb_spy_s0 && !apb_error_s0;
  end else begin : g_no_spy
    logic spy_ctrl_unused;

    assign spy_ctrl_unused = apb_write_select_s1.spy_ctrl;
    assign ctrl_spy_source = '0;
    assign ctrl_spy_frames = '0;
    assign ctrl_spy_arm    = 1'b0;
    assign ctrl_spy_read   = 1'b0;
  end

  assign ctrl_spy_read_addr = paddr[10:4];

  // counters
  wv_counters u_counters (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_counters_clear      (apb_counters_clear),
      .rx_ctrl_lane_events     (rx_ctrl_lane_events),
      .rx_ctrl_adopt           (rx_ctrl_adopt),
      .rx_ctrl_stretch         (rx_ctrl_stretch),
      .framer_ctrl_frame_sent  (framer_ctrl_frame_sent),
      .counters_apb_lane       (counters_apb_lane),
      .counters_apb_frames_sent(counters_apb_frames_sent),
      .counters_apb_adoptions  (counters_apb_adoptions),
      .counters_apb_stretches  (counters_apb_stretches)
  );

endmodule
