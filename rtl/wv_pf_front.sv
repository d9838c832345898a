module wv_pf_front
  import wv_pkg::TICK_W;
  import wv_bdt_pkg::slot_t;
  import wv_bdt_pkg::frame_end_t;
  import wv_pf_pkg::*;
#(
    parameter int unsigned TRACK_WAIT = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  slot_t                              calo_rx_slot_x1,
    input  frame_end_t                         calo_rx_end_x1,
    input  slot_t                              track_rx_slot_x1,
    input  frame_end_t                         track_rx_end_x1,
    input  pass_cfg_t                          ctrl_front_cfg,
    output object_t      [    NUM_OBJECTS-1:0] front_core_objects,
    output pass_track_t                        front_core_track_r1,
    output vertex_t                            front_core_vertex,
    output pass_cfg_t                          front_core_cfg,
    output logic                               front_framer_start_r1,
    output pass_header_t                       front_framer_header_r1,
    output calo_events_t                       front_ctrl_calo_events,
    output slot_events_t                       front_ctrl_slot_events,
    output pass_events_t                       front_ctrl_pass_events,
    output slot_status_t [NUM_TRACK_SLOTS-1:0] front_ctrl_slot_status,
    output logic                               front_ctrl_turn
);

  logic    [         TICK_W-1:0]             calo_reader_tick;
  logic                                      calo_reader_lane_error;
  logic                                      calo_reader_error;

  track_t                                    slots_reader_track_r0;
  vertex_t                                   slots_reader_vertex_r0;
  logic    [NUM_TRACK_SLOTS-1:0][TICK_W-1:0] slots_reader_tick;

  logic                                      reader_slots_busy_r0;
  logic                                      reader_slots_select_r0;
  logic                                      reader_slots_slot_r0;
  logic    [  TRACK_INDEX_W-1:0]             reader_slots_word_r0;

  // calo frames
  wv_pf_calo_slots u_calo_slots (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .calo_rx_slot_x1       (calo_rx_slot_x1),
      .calo_rx_end_x1        (calo_rx_end_x1),
      .front_core_objects    (front_core_objects),
      .calo_reader_tick      (calo_reader_tick),
      .calo_reader_lane_error(calo_reader_lane_error),
      .calo_reader_error     (calo_reader_error),
      .front_ctrl_calo_events(front_ctrl_calo_events)
  );

  // track frames
  wv_pf_track_slots u_track_slots (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .track_rx_slot_x1      (track_rx_slot_x1),
      .track_rx_end_x1       (track_rx_end_x1),
      .reader_slots_busy_r0  (reader_slots_busy_r0),
      .reader_slots_select_r0(reader_slots_select_r0),
      .reader_slots_slot_r0  (reader_slots_slot_r0),
      .reader_slots_word_r0  (reader_slots_word_r0),
      .slots_reader_track_r0 (slots_reader_track_r0),
      .slots_reader_vertex_r0(slots_reader_vertex_r0),
      .slots_reader_tick     (slots_reader_tick),
      .front_ctrl_slot_events(front_ctrl_slot_events),
      .front_ctrl_slot_status(front_ctrl_slot_status),
      .front_ctrl_turn       (front_ctrl_turn)
  );

  // pass start, selection and read
  wv_pf_pass_reader #(
      .TRACK_WAIT(TRACK_WAIT)
  ) u_pass_reader (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .calo_rx_end_valid_x1  (calo_rx_end_x1.valid),
      .track_rx_end_x1       (track_rx_end_x1),
      .calo_reader_tick      (calo_reader_tick),
      .calo_reader_lane_error(calo_reader_lane_error),
      .calo_reader_error     (calo_reader_error),
      .slots_reader_status   (front_ctrl_slot_status),
      .slots_reader_tick     (slots_reader_tick),
      .slots_reader_turn     (front_ctrl_turn),
      .slots_reader_track_r0 (slots_reader_track_r0),
      .slots_reader_vertex_r0(slots_reader_vertex_r0),
      .ctrl_front_cfg        (ctrl_front_cfg),
      .reader_slots_busy_r0  (reader_slots_busy_r0),
      .reader_slots_select_r0(reader_slots_select_r0),
      .reader_slots_slot_r0  (reader_slots_slot_r0),
      .reader_slots_word_r0  (reader_slots_word_r0),
      .front_core_track_r1   (front_core_track_r1),
      .front_core_vertex     (front_core_vertex),
      .front_core_cfg        (front_core_cfg),
      .front_framer_start_r1 (front_framer_start_r1),
      .front_framer_header_r1(front_framer_header_r1),
      .front_ctrl_pass_events(front_ctrl_pass_events)
  );

endmodule
