module wv_cover_pf_track_slots
  import wv_bdt_pkg::POSITION_W;
  import wv_bdt_pkg::slot_t;
  import wv_pf_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input slot_t                              track_rx_slot_x1,
    input logic                               reader_slots_busy_r0,
    input logic                               reader_slots_select_r0,
    input logic                               reader_slots_slot_r0,
    input logic         [  TRACK_INDEX_W-1:0] reader_slots_word_r0,
    input slot_status_t [NUM_TRACK_SLOTS-1:0] status,
    input logic                               turn,
    input logic                               start_x1,
    input logic                               open_x1,
    input logic                               write_x1,
    input logic                               target_x1,
    input slot_events_t                       front_ctrl_slot_events
);

  localparam logic [POSITION_W-1:0] LAST_POSITION = '1;

  logic under_read;

  assign under_read = reader_slots_busy_r0 && (reader_slots_slot_r0 == target_x1);

  // frames started over the slot under read
  c_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) front_ctrl_slot_events.dropped);

  c_dropped_one_word_early :
  cover property (@(posedge clk) disable iff (!rst_n)
      front_ctrl_slot_events.dropped &&
      reader_slots_word_r0 + TRACK_INDEX_W'(1) == track_rx_slot_x1.position);

  c_written_behind_read :
  cover property (@(posedge clk) disable iff (!rst_n) write_x1 && !start_x1 && under_read);

  c_back_dated_behind_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      open_x1 && under_read && track_rx_slot_x1.position != '0);

  // frames written over
  c_unused :
  cover property (@(posedge clk) disable iff (!rst_n) front_ctrl_slot_events.unused);

  c_selected_as_written_over :
  cover property (@(posedge clk) disable iff (!rst_n)
      open_x1 && reader_slots_select_r0 && (reader_slots_slot_r0 == turn));

  // a frame that starts on its word 15 opens and closes its slot in one cycle
  c_start_on_last_word :
  cover property (@(posedge clk) disable iff (!rst_n)
      open_x1 && track_rx_slot_x1.position == LAST_POSITION);

  // both slots hold complete good frames that no pass has read
  c_both_slots_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
      status[0].state == SLOT_COMPLETE && status[0].good && !status[0].used &&
      status[1].state == SLOT_COMPLETE && status[1].good && !status[1].used);

endmodule

bind wv_pf_track_slots wv_cover_pf_track_slots u_cover (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .track_rx_slot_x1      (track_rx_slot_x1),
    .reader_slots_busy_r0  (reader_slots_busy_r0),
    .reader_slots_select_r0(reader_slots_select_r0),
    .reader_slots_slot_r0  (reader_slots_slot_r0),
    .reader_slots_word_r0  (reader_slots_word_r0),
    .status                (status),
    .turn                  (turn),
    .start_x1              (start_x1),
    .open_x1               (open_x1),
    .write_x1              (write_x1),
    .target_x1             (target_x1),
    .front_ctrl_slot_events(front_ctrl_slot_events)
);
