module wv_cover_pf_front
  import wv_pkg::TICK_W;
  import wv_bdt_pkg::slot_t;
  import wv_bdt_pkg::frame_end_t;
  import wv_pf_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input slot_t                                          track_rx_slot_x1,
    input frame_end_t                                     track_rx_end_x1,
    input logic         [         TICK_W-1:0]             calo_reader_tick,
    input logic                                           calo_reader_error,
    input logic         [NUM_TRACK_SLOTS-1:0][TICK_W-1:0] slots_reader_tick,
    input slot_status_t [NUM_TRACK_SLOTS-1:0]             front_ctrl_slot_status,
    input logic                                           front_ctrl_turn,
    input slot_events_t                                   front_ctrl_slot_events,
    input pass_events_t                                   front_ctrl_pass_events,
    input logic                                           reader_slots_busy_r0,
    input logic                                           reader_slots_select_r0,
    input logic                                           reader_slots_slot_r0,
    input logic         [  TRACK_INDEX_W-1:0]             reader_slots_word_r0
);

  logic [NUM_TRACK_SLOTS-1:0] complete_before;
  logic                       track_good;
  logic                       newest_writing;
  logic [         TICK_W-1:0] turn_tick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_before <= '0;
    end else begin
      for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
        complete_before[slot] <= front_ctrl_slot_status[slot].state == SLOT_COMPLETE;
      end
    end
  end

  assign track_good = track_rx_end_x1.valid && !track_rx_end_x1.crc_error &&
      !track_rx_end_x1.framing_error && !track_rx_end_x1.lane_id_error;
  assign newest_writing = front_ctrl_slot_status[!front_ctrl_turn].state == SLOT_WRITING;
  assign turn_tick = slots_reader_tick[front_ctrl_turn];

  // the late edge, a frame ending in p - 2 whose slot is complete in p
  c_window_late_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      reader_slots_select_r0 && !complete_before[reader_slots_slot_r0]);

  // one cycle past it, the frame of the pass's tick still being written at p
  c_window_past_late_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      front_ctrl_pass_events.missing && track_good && newest_writing &&
      slots_reader_tick[!front_ctrl_turn] == calo_reader_tick);

  // The early edge is the next frame into the slot under read starting in s = p - 1, so that
  // every word it writes lands right after the read of that word.
  c_window_early_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      track_rx_slot_x1.in_frame && track_rx_slot_x1.first && !front_ctrl_slot_events.dropped &&
      reader_slots_busy_r0 && reader_slots_slot_r0 == front_ctrl_turn &&
      reader_slots_word_r0 == track_rx_slot_x1.position);

  // one cycle past it, that frame starting in s = p - 2 over the frame of the pass
  c_window_past_early_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      front_ctrl_pass_events.missing && !calo_reader_error && $past(
      front_ctrl_slot_events.unused
  ) && calo_reader_tick == $past(
      turn_tick
  ));

endmodule

bind wv_pf_front wv_cover_pf_front u_cover (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .track_rx_slot_x1      (track_rx_slot_x1),
    .track_rx_end_x1       (track_rx_end_x1),
    .calo_reader_tick      (calo_reader_tick),
    .calo_reader_error     (calo_reader_error),
    .slots_reader_tick     (slots_reader_tick),
    .front_ctrl_slot_status(front_ctrl_slot_status),
    .front_ctrl_turn       (front_ctrl_turn),
    .front_ctrl_slot_events(front_ctrl_slot_events),
    .front_ctrl_pass_events(front_ctrl_pass_events),
    .reader_slots_busy_r0  (reader_slots_busy_r0),
    .reader_slots_select_r0(reader_slots_select_r0),
    .reader_slots_slot_r0  (reader_slots_slot_r0),
    .reader_slots_word_r0  (reader_slots_word_r0)
);
