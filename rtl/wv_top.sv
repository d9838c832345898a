module wv_top
  import wv_pkg::*;
#(
    parameter bit EG_EN  = 1'b1,
    parameter bit SPY_EN = 1'b1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [ NUM_LANES-1:0]                 rx_valid,
    input  logic [ NUM_LANES-1:0][    DATA_W-1:0] rx_data,
    input  logic [ NUM_LANES-1:0][SIDEBAND_W-1:0] rx_sideband,
    output logic                                  tx_valid,
    output logic [    DATA_W-1:0]                 tx_data,
    output logic [SIDEBAND_W-1:0]                 tx_sideband,
    input  logic                                  psel,
    input  logic                                  penable,
    input  logic                                  pwrite,
    input  logic [APB_ADDR_W-1:0]                 paddr,
    input  logic [APB_DATA_W-1:0]                 pwdata,
    output logic [APB_DATA_W-1:0]                 prdata,
    output logic                                  pready,
    output logic                                  pslverr
);

  logic                             rst_sync_n;

  // receiver
  raw_row_t                         rx_solver_row;
  logic                             rx_solver_rec_valid;
  tick_rec_t                        rx_solver_rec;
  align_state_e                     rx_ctrl_state;
  logic         [    NUM_LANES-1:0] rx_ctrl_in_sync;
  lane_events_t [    NUM_LANES-1:0] rx_ctrl_lane_events;
  logic                             rx_ctrl_adopt;
  logic                             rx_ctrl_stretch;
  logic                             rx_spy_valid;
  logic         [        ROW_W-1:0] rx_spy_row;
  lane_word_t   [    NUM_LANES-1:0] rx_spy_words;

  // solver and hold
  tower_row_t                       hold_engine_row;
  tick_rec_t                        hold_engine_rec;
  logic                             solver_ctrl_pending;
  logic                             solver_ctrl_copy;
  logic         [      EPOCH_W-1:0] solver_ctrl_epoch;
  logic                             solver_ctrl_configured;
  logic         [   APB_DATA_W-1:0] solver_ctrl_stage_rdata;

  // control
  logic         [    NUM_LANES-1:0] ctrl_rx_lane_en;
  logic                             ctrl_rx_realign;
  logic                             ctrl_solver_stage_write;
  logic         [TOWER_INDEX_W-1:0] ctrl_solver_stage_tower;
  stage_word_e                      ctrl_solver_stage_word;
  logic         [   APB_DATA_W-1:0] ctrl_solver_stage_wdata;
  logic         [TOWER_INDEX_W-1:0] ctrl_solver_stage_read_tower;
  stage_word_e                      ctrl_solver_stage_read_word;
  logic                             ctrl_solver_commit;
  thresholds_t                      ctrl_cand_thresholds;
  logic         [              3:0] ctrl_framer_tx_lane_id;
  logic                             ctrl_spy_arm;
  logic         [    SPY_SRC_W-1:0] ctrl_spy_source;
  logic         [              2:0] ctrl_spy_frames;
  logic                             ctrl_spy_read;
  logic         [   SPY_ADDR_W-1:0] ctrl_spy_read_addr;

  // back end
  window_row_t                      engine_cand_windows;
  logic                             engine_framer_valid;
  logic         [        ROW_W-1:0] engine_framer_row;
  logic         [         ET_W-1:0] engine_framer_e_sum;
  logic         [         ET_W-1:0] engine_framer_f_sum;
  logic                             cand_sorter_valid;
  logic                             cand_sorter_first;
  logic                             cand_sorter_last;
  jet_cand_t    [    NUM_PAIRS-1:0] cand_jet_slots;
  cand_t        [    NUM_PAIRS-1:0] cand_eg_slots;
  logic         [         HT_W-1:0] cand_framer_ht;
  jet_cand_t    [     LIST_LEN-1:0] jet_framer_list;
  logic                             jet_framer_done;
  cand_t        [     LIST_LEN-1:0] eg_framer_list;
  logic                             framer_ctrl_frame_sent;
  logic                             spy_ctrl_busy;
  logic                             spy_ctrl_done;
  lane_word_t                       spy_ctrl_rdata;

  wv_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  wv_link_rx u_link_rx (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .rx_valid           (rx_valid),
      .rx_data            (rx_data),
      .rx_sideband        (rx_sideband),
      .ctrl_rx_lane_en    (ctrl_rx_lane_en),
      .ctrl_rx_realign    (ctrl_rx_realign),
      .rx_solver_row      (rx_solver_row),
      .rx_solver_rec_valid(rx_solver_rec_valid),
      .rx_solver_rec      (rx_solver_rec),
      .rx_ctrl_state      (rx_ctrl_state),
      .rx_ctrl_in_sync    (rx_ctrl_in_sync),
      .rx_ctrl_lane_events(rx_ctrl_lane_events),
      .rx_ctrl_adopt      (rx_ctrl_adopt),
      .rx_ctrl_stretch    (rx_ctrl_stretch),
      .rx_spy_valid       (rx_spy_valid),
      .rx_spy_row         (rx_spy_row),
      .rx_spy_words       (rx_spy_words)
  );

  wv_tower_solver u_tower_solver (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .rx_solver_row               (rx_solver_row),
      .rx_solver_rec_valid         (rx_solver_rec_valid),
      .rx_solver_rec               (rx_solver_rec),
      .rx_solver_state             (rx_ctrl_state),
      .ctrl_solver_stage_write     (ctrl_solver_stage_write),
      .ctrl_solver_stage_tower     (ctrl_solver_stage_tower),
      .ctrl_solver_stage_word      (ctrl_solver_stage_word),
      .ctrl_solver_stage_wdata     (ctrl_solver_stage_wdata),
      .ctrl_solver_stage_read_tower(ctrl_solver_stage_read_tower),
      .ctrl_solver_stage_read_word (ctrl_solver_stage_read_word),
      .ctrl_solver_commit          (ctrl_solver_commit),
      .solver_ctrl_stage_rdata     (solver_ctrl_stage_rdata),
      .solver_ctrl_pending         (solver_ctrl_pending),
      .solver_ctrl_copy            (solver_ctrl_copy),
      .solver_ctrl_epoch           (solver_ctrl_epoch),
      .solver_ctrl_configured      (solver_ctrl_configured),
      .hold_engine_row             (hold_engine_row),
      .hold_engine_rec             (hold_engine_rec)
  );

  wv_window_engine #(
      .EG_EN(EG_EN)
  ) u_window_engine (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .hold_engine_row    (hold_engine_row),
      .engine_cand_windows(engine_cand_windows),
      .engine_framer_valid(engine_framer_valid),
      .engine_framer_row  (engine_framer_row),
      .engine_framer_e_sum(engine_framer_e_sum),
      .engine_framer_f_sum(engine_framer_f_sum)
  );

  wv_cand_builder #(
      .EG_EN(EG_EN)
  ) u_cand_builder (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .engine_cand_windows (engine_cand_windows),
      .ctrl_cand_thresholds(ctrl_cand_thresholds),
      .cand_sorter_valid   (cand_sorter_valid),
      .cand_sorter_first   (cand_sorter_first),
      .cand_sorter_last    (cand_sorter_last),
      .cand_jet_slots      (cand_jet_slots),
      .cand_eg_slots       (cand_eg_slots),
      .cand_framer_ht      (cand_framer_ht)
  );

  wv_sorter #(
      .slot_t     (jet_cand_t),
      .LIST_LENGTH(LIST_LEN),
      .NUM_INPUTS (NUM_PAIRS),
      .KEY_W      (J_W)
  ) u_jet_sorter (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cand_sorter_valid (cand_sorter_valid),
      .cand_sorter_first (cand_sorter_first),
      .cand_sorter_last  (cand_sorter_last),
      .cand_sorter_slots (cand_jet_slots),
      .sorter_framer_list(jet_framer_list),
      .sorter_framer_done(jet_framer_done)
  );

  if (EG_EN) begin : g_eg_sorter
    wv_sorter #(
        .slot_t     (cand_t),
        .LIST_LENGTH(LIST_LEN),
        .NUM_INPUTS (NUM_PAIRS),
        .KEY_W      (G_W)
    ) u_eg_sorter (
        .clk               (clk),
        .rst_n             (rst_sync_n),
        .cand_sorter_valid (cand_sorter_valid),
        .cand_sorter_first (cand_sorter_first),
        .cand_sorter_last  (cand_sorter_last),
        .cand_sorter_slots (cand_eg_slots),
        .sorter_framer_list(eg_framer_list),
        .sorter_framer_done()
    );
  end else begin : g_no_eg_sorter
    assign eg_framer_list = '0;
  end

  wv_framer #(
      .EG_EN(EG_EN)
  ) u_framer (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .engine_framer_valid   (engine_framer_valid),
      .engine_framer_row     (engine_framer_row),
      .engine_framer_e_sum   (engine_framer_e_sum),
      .engine_framer_f_sum   (engine_framer_f_sum),
      .hold_engine_rec       (hold_engine_rec),
      .cand_framer_ht        (cand_framer_ht),
      .jet_framer_list       (jet_framer_list),
      .jet_framer_done       (jet_framer_done),
      .eg_framer_list        (eg_framer_list),
      .ctrl_framer_tx_lane_id(ctrl_framer_tx_lane_id),
      .framer_ctrl_frame_sent(framer_ctrl_frame_sent),
      .tx_valid              (tx_valid),
      .tx_data               (tx_data),
      .tx_sideband           (tx_sideband)
  );

  wv_ctrl #(
      .EG_EN (EG_EN),
      .SPY_EN(SPY_EN)
  ) u_ctrl (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .psel                        (psel),
      .penable                     (penable),
      .pwrite                      (pwrite),
      .paddr                       (paddr),
      .pwdata                      (pwdata),
      .prdata                      (prdata),
      .pready                      (pready),
      .pslverr                     (pslverr),
      .rx_ctrl_state               (rx_ctrl_state),
      .rx_ctrl_in_sync             (rx_ctrl_in_sync),
      .rx_ctrl_lane_events         (rx_ctrl_lane_events),
      .rx_ctrl_adopt               (rx_ctrl_adopt),
      .rx_ctrl_stretch             (rx_ctrl_stretch),
      .ctrl_rx_lane_en             (ctrl_rx_lane_en),
      .ctrl_rx_realign             (ctrl_rx_realign),
      .ctrl_solver_stage_write     (ctrl_solver_stage_write),
      .ctrl_solver_stage_tower     (ctrl_solver_stage_tower),
      .ctrl_solver_stage_word      (ctrl_solver_stage_word),
      .ctrl_solver_stage_wdata     (ctrl_solver_stage_wdata),
      .ctrl_solver_stage_read_tower(ctrl_solver_stage_read_tower),
      .ctrl_solver_stage_read_word (ctrl_solver_stage_read_word),
      .ctrl_solver_commit          (ctrl_solver_commit),
      .solver_ctrl_stage_rdata     (solver_ctrl_stage_rdata),
      .solver_ctrl_pending         (solver_ctrl_pending),
      .solver_ctrl_copy            (solver_ctrl_copy),
      .solver_ctrl_epoch           (solver_ctrl_epoch),
      .solver_ctrl_configured      (solver_ctrl_configured),
      .ctrl_cand_thresholds        (ctrl_cand_thresholds),
      .ctrl_framer_tx_lane_id      (ctrl_framer_tx_lane_id),
      .framer_ctrl_frame_sent      (framer_ctrl_frame_sent),
      .ctrl_spy_arm                (ctrl_spy_arm),
      .ctrl_spy_source             (ctrl_spy_source),
      .ctrl_spy_frames             (ctrl_spy_frames),
      .ctrl_spy_read               (ctrl_spy_read),
      .ctrl_spy_read_addr          (ctrl_spy_read_addr),
      .spy_ctrl_busy               (spy_ctrl_busy),
      .spy_ctrl_done               (spy_ctrl_done),
      .spy_ctrl_rdata              (spy_ctrl_rdata)
  );

  if (SPY_EN) begin : g_spy
    wv_spy u_spy (
        .clk               (clk),
        .rst_n             (rst_sync_n),
        .ctrl_spy_arm      (ctrl_spy_arm),
        .ctrl_spy_source   (ctrl_spy_source),
        .ctrl_spy_frames   (ctrl_spy_frames),
        .ctrl_spy_read     (ctrl_spy_read),
        .ctrl_spy_read_addr(ctrl_spy_read_addr),
        .rx_spy_valid      (rx_spy_valid),
        .rx_spy_row        (rx_spy_row),
        .rx_spy_words      (rx_spy_words),
        .tx_spy_valid      (tx_valid),
        .tx_spy_data       (tx_data),
        .tx_spy_sideband   (tx_sideband),
        .spy_ctrl_busy     (spy_ctrl_busy),
        .spy_ctrl_done     (spy_ctrl_done),
        .spy_ctrl_rdata    (spy_ctrl_rdata)
    );
  end else begin : g_no_spy
    assign spy_ctrl_busy  = 1'b0;
    assign spy_ctrl_done  = 1'b0;
    assign spy_ctrl_rdata = '0;
  end

endmodule
