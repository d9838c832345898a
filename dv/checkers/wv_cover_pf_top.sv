module wv_cover_pf_top
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::SB_LANE_ID;
  import wv_bdt_pkg::POSITION_W;
  import wv_bdt_pkg::slot_t;
  import wv_bdt_pkg::frame_end_t;
  import wv_bdt_pkg::rx_events_t;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rst_sync_n,
    input logic                        calo_rx_valid,
    input logic       [    DATA_W-1:0] calo_rx_data,
    input slot_t                       calo_rx_slot_x1,
    input frame_end_t                  calo_rx_end_x1,
    input rx_events_t                  calo_rx_events,
    input logic       [SIDEBAND_W-1:0] ctrl_calo_lane_id,
    input logic                        track_rx_valid,
    input logic       [    DATA_W-1:0] track_rx_data,
    input slot_t                       track_rx_slot_x1,
    input frame_end_t                  track_rx_end_x1,
    input rx_events_t                  track_rx_events,
    input logic       [SIDEBAND_W-1:0] ctrl_track_lane_id,
    input logic                        tx_valid,
    input logic                        psel
);

  localparam logic [POSITION_W-1:0] LAST_POSITION = '1;
  localparam logic [POSITION_W-1:0] LANE_ID_POSITION = POSITION_W'(SB_LANE_ID);

  logic [POSITION_W-1:0] calo_index;
  logic [POSITION_W-1:0] track_index;
  logic                  calo_running;
  logic                  track_running;

  // The slot in the input register is the one before the pins, so a frame runs on the pins
  // while that slot is in a frame and is not its word 15.
  assign calo_index = calo_rx_data[DATA_W-1-:POSITION_W];
  assign track_index = track_rx_data[DATA_W-1-:POSITION_W];
  assign calo_running = calo_rx_slot_x1.in_frame && calo_rx_slot_x1.position != LAST_POSITION;
  assign track_running = track_rx_slot_x1.in_frame && track_rx_slot_x1.position != LAST_POSITION;

  // calo lane
  c_calo_good_frame :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      calo_rx_end_x1.valid && !calo_rx_end_x1.crc_error && !calo_rx_end_x1.framing_error &&
      !calo_rx_end_x1.lane_id_error);

  c_calo_crc_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n) calo_rx_end_x1.crc_error);

  c_calo_framing_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n) calo_rx_end_x1.framing_error);

  c_calo_missing_word :
  cover property (@(posedge clk) disable iff (!rst_sync_n) calo_running && !calo_rx_valid);

  c_calo_index_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      calo_running && calo_rx_valid && calo_index != '0 &&
      calo_index != calo_rx_slot_x1.position + POSITION_W'(1));

  c_calo_lane_id_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n) calo_rx_end_x1.lane_id_error);

  c_calo_lost_frame :
  cover property (@(posedge clk) disable iff (!rst_sync_n) calo_rx_events.lost);

  c_calo_stray :
  cover property (@(posedge clk) disable iff (!rst_sync_n) calo_rx_events.stray);

  c_calo_back_dated :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      calo_rx_slot_x1.in_frame && calo_rx_slot_x1.first && calo_rx_slot_x1.position != '0);

  // track lane
  c_track_good_frame :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      track_rx_end_x1.valid && !track_rx_end_x1.crc_error && !track_rx_end_x1.framing_error &&
      !track_rx_end_x1.lane_id_error);

  c_track_crc_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n) track_rx_end_x1.crc_error);

  c_track_framing_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n) track_rx_end_x1.framing_error);

  c_track_missing_word :
  cover property (@(posedge clk) disable iff (!rst_sync_n) track_running && !track_rx_valid);

  c_track_index_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      track_running && track_rx_valid && track_index != '0 &&
      track_index != track_rx_slot_x1.position + POSITION_W'(1));

  c_track_lane_id_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n) track_rx_end_x1.lane_id_error);

  c_track_lost_frame :
  cover property (@(posedge clk) disable iff (!rst_sync_n) track_rx_events.lost);

  c_track_stray :
  cover property (@(posedge clk) disable iff (!rst_sync_n) track_rx_events.stray);

  c_track_back_dated :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      track_rx_slot_x1.in_frame && track_rx_slot_x1.first && track_rx_slot_x1.position != '0);

  // lane IDs written in the last cycle that a frame takes them, and one cycle later
  c_calo_lane_id_at_cutoff :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      calo_rx_slot_x1.in_frame && calo_rx_slot_x1.position == LANE_ID_POSITION &&
      ctrl_calo_lane_id != $past(
      ctrl_calo_lane_id
  ));

  c_calo_lane_id_after_cutoff :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      calo_rx_slot_x1.in_frame && calo_rx_slot_x1.position == LANE_ID_POSITION + POSITION_W'(1) &&
      ctrl_calo_lane_id != $past(
      ctrl_calo_lane_id
  ));

  c_track_lane_id_at_cutoff :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      track_rx_slot_x1.in_frame && track_rx_slot_x1.position == LANE_ID_POSITION &&
      ctrl_track_lane_id != $past(
      ctrl_track_lane_id
  ));

  c_track_lane_id_after_cutoff :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      track_rx_slot_x1.in_frame && track_rx_slot_x1.position == LANE_ID_POSITION + POSITION_W'(1) &&
      ctrl_track_lane_id != $past(
      ctrl_track_lane_id
  ));

  // reset in mid-traffic
  c_reset_during_calo_input :
  cover property (@(posedge clk) rst_n && calo_rx_valid ##1 !rst_n);

  c_reset_during_track_input :
  cover property (@(posedge clk) rst_n && track_rx_valid ##1 !rst_n);

  c_reset_during_output :
  cover property (@(posedge clk) rst_n && tx_valid ##1 !rst_n);

  c_reset_during_transfer :
  cover property (@(posedge clk) rst_n && psel ##1 !rst_n);

  // first cycle out of reset
  c_input_first_cycle_after_reset :
  cover property (@(posedge clk) !rst_sync_n ##1 rst_sync_n && calo_rx_valid && track_rx_valid);

  c_access_first_cycle_after_reset :
  cover property (@(posedge clk) !rst_sync_n ##1 rst_sync_n && psel);

endmodule

bind wv_pf_top wv_cover_pf_top u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .rst_sync_n        (rst_sync_n),
    .calo_rx_valid     (calo_rx_valid),
    .calo_rx_data      (calo_rx_data),
    .calo_rx_slot_x1   (calo_rx_slot_x1),
    .calo_rx_end_x1    (calo_rx_end_x1),
    .calo_rx_events    (calo_rx_events),
    .ctrl_calo_lane_id (ctrl_calo_lane_id),
    .track_rx_valid    (track_rx_valid),
    .track_rx_data     (track_rx_data),
    .track_rx_slot_x1  (track_rx_slot_x1),
    .track_rx_end_x1   (track_rx_end_x1),
    .track_rx_events   (track_rx_events),
    .ctrl_track_lane_id(ctrl_track_lane_id),
    .tx_valid          (tx_valid),
    .psel              (psel)
);
