module wv_pf_track_slots_checker
  import wv_bdt_pkg::slot_t;
  import wv_bdt_pkg::frame_end_t;
  import wv_pf_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input slot_t                              track_rx_slot_x1,
    input frame_end_t                         track_rx_end_x1,
    input logic                               reader_slots_busy_r0,
    input logic                               reader_slots_select_r0,
    input logic                               reader_slots_slot_r0,
    input logic         [  TRACK_INDEX_W-1:0] reader_slots_word_r0,
    input slot_status_t [NUM_TRACK_SLOTS-1:0] front_ctrl_slot_status,
    input logic                               front_ctrl_turn,
    input slot_events_t                       front_ctrl_slot_events,
    input logic                               start_x1,
    input logic                               write_x1,
    input logic                               target_x1
);

  // writes and the read of the same slot
  a_write_behind_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_x1 && reader_slots_busy_r0 && (target_x1 == reader_slots_slot_r0) |->
      (track_rx_slot_x1.position <= reader_slots_word_r0))
  else $error("track slots write word %0d before the pass reads it", track_rx_slot_x1.position);

  a_write_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) write_x1 |-> track_rx_slot_x1.in_frame)
  else $error("track slots write outside a frame");

  a_write_target_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_x1 && !start_x1 |-> front_ctrl_slot_status[target_x1].state == SLOT_WRITING)
  else $error("track slots write a slot that is not being written");

  a_selected_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_slots_select_r0 |->
      (front_ctrl_slot_status[reader_slots_slot_r0].state == SLOT_COMPLETE) &&
      front_ctrl_slot_status[reader_slots_slot_r0].good)
  else $error("track slots: a pass selects a slot that is not complete and good");

  a_selected_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_slots_select_r0 |-> !front_ctrl_slot_status[reader_slots_slot_r0].used)
  else $error("track slots: a pass selects a slot that a pass has read");

  a_select_marks_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_slots_select_r0 && !(start_x1 && write_x1 && (target_x1 == reader_slots_slot_r0))
      |=> front_ctrl_slot_status[$past(
      reader_slots_slot_r0
  )].used)
  else $error("track slots: a slot read by a pass not marked read");

  a_select_starts_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_slots_select_r0 |-> reader_slots_busy_r0 && (reader_slots_word_r0 == '0))
  else $error("track slots: a selection not at word 0 of the read");

  // events and turn
  a_drop_only_back_dated :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_ctrl_slot_events.dropped |-> start_x1 && (track_rx_slot_x1.position != '0))
  else $error("track slots drop a frame that starts on word 0");

  a_drop_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_ctrl_slot_events.dropped |-> !write_x1 ##1 $stable(
      front_ctrl_turn
  ))
  else $error("track slots write or turn on a dropped frame");

  a_events_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(front_ctrl_slot_events.dropped && front_ctrl_slot_events.unused))
  else $error("track slots count one frame dropped and unused");

  a_turn_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_x1 && write_x1 |=> front_ctrl_turn != $past(
      front_ctrl_turn
  ))
  else $error("track slots turn does not move on a frame written");

  a_complete_on_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_x1 && track_rx_end_x1.valid |=>
      front_ctrl_slot_status[$past(
      target_x1
  )].state == SLOT_COMPLETE)
  else $error("track slots not complete after the frame's outcome");

endmodule

bind wv_pf_track_slots wv_pf_track_slots_checker u_track_slots_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .track_rx_slot_x1      (track_rx_slot_x1),
    .track_rx_end_x1       (track_rx_end_x1),
    .reader_slots_busy_r0  (reader_slots_busy_r0),
    .reader_slots_select_r0(reader_slots_select_r0),
    .reader_slots_slot_r0  (reader_slots_slot_r0),
    .reader_slots_word_r0  (reader_slots_word_r0),
    .front_ctrl_slot_status(front_ctrl_slot_status),
    .front_ctrl_turn       (front_ctrl_turn),
    .front_ctrl_slot_events(front_ctrl_slot_events),
    .start_x1              (start_x1),
    .write_x1              (write_x1),
    .target_x1             (target_x1)
);
