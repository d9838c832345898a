module wv_pf_top
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_bdt_pkg::slot_t;
  import wv_bdt_pkg::frame_sums_t;
  import wv_bdt_pkg::frame_end_t;
  import wv_bdt_pkg::rx_events_t;
  import wv_pf_pkg::*;
#(
    parameter int unsigned TRACK_WAIT = 8
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  calo_rx_valid,
    input  logic [    DATA_W-1:0] calo_rx_data,
    input  logic [SIDEBAND_W-1:0] calo_rx_sideband,
    input  logic                  track_rx_valid,
    input  logic [    DATA_W-1:0] track_rx_data,
    input  logic [SIDEBAND_W-1:0] track_rx_sideband,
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

  if (TRACK_WAIT > MAX_TRACK_WAIT) begin : g_track_wait_check
    $error("TRACK_WAIT must lie between 0 and %0d", MAX_TRACK_WAIT);
  end

  logic rst_sync_n;

  slot_t calo_rx_slot_x1;
  frame_sums_t calo_rx_sums_unused;
  frame_end_t calo_rx_end_x1;
  rx_events_t calo_rx_events;

  slot_t track_rx_slot_x1;
  frame_sums_t track_rx_sums_unused;
  frame_end_t track_rx_end_x1;
  rx_events_t track_rx_events;

  object_t [NUM_OBJECTS-1:0] front_core_objects;
  pass_track_t front_core_track_r1;
  vertex_t front_core_vertex;
  pass_cfg_t front_core_cfg;
  logic front_framer_start_r1;
  pass_header_t front_framer_header_r1;
  calo_events_t front_ctrl_calo_events;
  slot_events_t front_ctrl_slot_events;
  pass_events_t front_ctrl_pass_events;
  slot_status_t [NUM_TRACK_SLOTS-1:0] front_ctrl_slot_status;
  logic front_ctrl_turn;

  charged_out_t core_framer_charged_r7;
  logic core_ctrl_fake_r6;
  logic core_final_handoff_r22;
  object_t [NUM_OBJECTS-1:0] core_final_objects_r22;
  logic [NUM_OBJECTS-1:0][LINKED_W-1:0] core_final_linked_r22;
  logic [NUM_OBJECTS-1:0][ALPHA_W-1:0] core_final_alpha_r22;
  pass_cfg_t core_final_cfg_r22;

  logic final_framer_valid;
  logic [OBJECT_INDEX_W-1:0] final_framer_index;
  candidate_t final_framer_candidate;

  logic framer_ctrl_frame_out;

  pass_cfg_t ctrl_front_cfg;
  logic [SIDEBAND_W-1:0] ctrl_calo_lane_id;
  logic [SIDEBAND_W-1:0] ctrl_track_lane_id;

  // reset release
  wv_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // calo lane
  wv_bdt_frame_rx u_calo_rx (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rx_valid        (calo_rx_valid),
      .rx_data         (calo_rx_data),
      .rx_sideband     (calo_rx_sideband),
      .ctrl_rx_lane_id (ctrl_calo_lane_id),
      .rx_slot_x1      (calo_rx_slot_x1),
      .rx_features_sums(calo_rx_sums_unused),
      .rx_framer_end_x1(calo_rx_end_x1),
      .rx_ctrl_events  (calo_rx_events)
  );

  // track lane
  wv_bdt_frame_rx u_track_rx (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .rx_valid        (track_rx_valid),
      .rx_data         (track_rx_data),
      .rx_sideband     (track_rx_sideband),
      .ctrl_rx_lane_id (ctrl_track_lane_id),
      .rx_slot_x1      (track_rx_slot_x1),
      .rx_features_sums(track_rx_sums_unused),
      .rx_framer_end_x1(track_rx_end_x1),
      .rx_ctrl_events  (track_rx_events)
  );

  // calo slots, track slots and pass reader
  wv_pf_front #(
      .TRACK_WAIT(TRACK_WAIT)
  ) u_front (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .calo_rx_slot_x1       (calo_rx_slot_x1),
      .calo_rx_end_x1        (calo_rx_end_x1),
      .track_rx_slot_x1      (track_rx_slot_x1),
      .track_rx_end_x1       (track_rx_end_x1),
      .ctrl_front_cfg        (ctrl_front_cfg),
      .front_core_objects    (front_core_objects),
      .front_core_track_r1   (front_core_track_r1),
      .front_core_vertex     (front_core_vertex),
      .front_core_cfg        (front_core_cfg),
      .front_framer_start_r1 (front_framer_start_r1),
      .front_framer_header_r1(front_framer_header_r1),
      .front_ctrl_calo_events(front_ctrl_calo_events),
      .front_ctrl_slot_events(front_ctrl_slot_events),
      .front_ctrl_pass_events(front_ctrl_pass_events),
      .front_ctrl_slot_status(front_ctrl_slot_status),
      .front_ctrl_turn       (front_ctrl_turn)
  );

  // association, pair units, link and accumulators
  wv_pf_pass_core u_pass_core (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .front_core_objects    (front_core_objects),
      .front_core_track_r1   (front_core_track_r1),
      .front_core_vertex     (front_core_vertex),
      .front_core_cfg        (front_core_cfg),
      .core_framer_charged_r7(core_framer_charged_r7),
      .core_ctrl_fake_r6     (core_ctrl_fake_r6),
      .core_final_handoff_r22(core_final_handoff_r22),
      .core_final_objects_r22(core_final_objects_r22),
      .core_final_linked_r22 (core_final_linked_r22),
      .core_final_alpha_r22  (core_final_alpha_r22),
      .core_final_cfg_r22    (core_final_cfg_r22)
  );

  // residuals, weights and neutral candidates
  wv_pf_finalizer u_finalizer (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .core_final_handoff_r22(core_final_handoff_r22),
      .core_final_objects_r22(core_final_objects_r22),
      .core_final_linked_r22 (core_final_linked_r22),
      .core_final_alpha_r22  (core_final_alpha_r22),
      .core_final_cfg_r22    (core_final_cfg_r22),
      .final_framer_valid    (final_framer_valid),
      .final_framer_index    (final_framer_index),
      .final_framer_candidate(final_framer_candidate)
  );

  // output frame
  wv_pf_framer u_framer (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .front_framer_start_r1 (front_framer_start_r1),
      .front_framer_header_r1(front_framer_header_r1),
      .core_framer_charged_r7(core_framer_charged_r7),
      .final_framer_valid    (final_framer_valid),
      .final_framer_index    (final_framer_index),
      .final_framer_candidate(final_framer_candidate),
      .framer_ctrl_frame_out (framer_ctrl_frame_out),
      .tx_valid              (tx_valid),
      .tx_data               (tx_data),
      .tx_sideband           (tx_sideband)
  );

  // registers and counters
  wv_pf_ctrl #(
      .TRACK_WAIT(TRACK_WAIT)
  ) u_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .paddr                 (paddr),
      .pwdata                (pwdata),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .calo_rx_events        (calo_rx_events),
      .track_rx_events       (track_rx_events),
      .front_ctrl_calo_events(front_ctrl_calo_events),
      .front_ctrl_slot_events(front_ctrl_slot_events),
      .front_ctrl_pass_events(front_ctrl_pass_events),
      .front_ctrl_slot_status(front_ctrl_slot_status),
      .front_ctrl_turn       (front_ctrl_turn),
      .core_ctrl_fake_r6     (core_ctrl_fake_r6),
      .framer_ctrl_frame_out (framer_ctrl_frame_out),
      .ctrl_front_cfg        (ctrl_front_cfg),
      .ctrl_calo_lane_id     (ctrl_calo_lane_id),
      .ctrl_track_lane_id    (ctrl_track_lane_id)
  );

endmodule
