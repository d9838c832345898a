module wv_pf_track_slots
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::TICK_W;
  import wv_pkg::SB_TICK_FIRST;
  import wv_bdt_pkg::POSITION_W;
  import wv_bdt_pkg::slot_t;
  import wv_bdt_pkg::frame_end_t;
  import wv_pf_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  slot_t                                          track_rx_slot_x1,
    input  frame_end_t                                     track_rx_end_x1,
    input  logic                                           reader_slots_busy_r0,
    input  logic                                           reader_slots_select_r0,
    input  logic                                           reader_slots_slot_r0,
    input  logic         [  TRACK_INDEX_W-1:0]             reader_slots_word_r0,
    output track_t                                         slots_reader_track_r0,
    output vertex_t                                        slots_reader_vertex_r0,
    output logic         [NUM_TRACK_SLOTS-1:0][TICK_W-1:0] slots_reader_tick,
    output slot_events_t                                   front_ctrl_slot_events,
    output slot_status_t [NUM_TRACK_SLOTS-1:0]             front_ctrl_slot_status,
    output logic                                           front_ctrl_turn
);

  localparam int unsigned TICK_NIBBLES = TICK_W / SIDEBAND_W;

  logic                                                                 turn;
  slot_status_t [NUM_TRACK_SLOTS-1:0]                                   status;

  logic                                                                 start_x1;
  logic                                                                 drop_x1;
  logic                                                                 open_x1;
  logic                                                                 write_x1;
  logic                                                                 close_x1;
  logic                                                                 target_x1;
  logic                                                                 good_x1;
  logic                                                                 unused_x1;

  track_t       [NUM_TRACK_SLOTS-1:0][  NUM_TRACKS-1:0]                 track_hold;
  vertex_t      [NUM_TRACK_SLOTS-1:0]                                   vertex_hold;
  logic         [NUM_TRACK_SLOTS-1:0][TICK_NIBBLES-1:0][SIDEBAND_W-1:0] tick_hold;

  // frame start
  // A start at position k in the cycle in which the pass reads word d of the same slot has
  // s = p + d - 1 - k, so the drop rule s < p - 1 becomes d < k.
  assign start_x1 = track_rx_slot_x1.in_frame && track_rx_slot_x1.first;
  assign drop_x1 = start_x1 && reader_slots_busy_r0 && (reader_slots_slot_r0 == turn) &&
      (reader_slots_word_r0 < track_rx_slot_x1.position);
  assign open_x1 = start_x1 && !drop_x1;

  // The frame being written is the only one in the slot written last, so that slot's state
  // tells whether the running frame is written or was dropped.
  assign target_x1 = start_x1 ? turn : !turn;
  assign write_x1 = open_x1 || (track_rx_slot_x1.in_frame && !track_rx_slot_x1.first &&
      (status[!turn].state == SLOT_WRITING));
  assign close_x1 = write_x1 && track_rx_end_x1.valid;
  assign good_x1 = !(track_rx_end_x1.crc_error || track_rx_end_x1.framing_error ||
      track_rx_end_x1.lane_id_error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn <= 1'b0;
    end else if (open_x1) begin
      turn <= !turn;
    end
  end

  // slot states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
    end else begin
      for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
        if (close_x1 && (target_x1 == 1'(slot))) begin
          status[slot].state <= SLOT_COMPLETE;
          status[slot].good  <= good_x1;
        end else if (open_x1 && (target_x1 == 1'(slot))) begin
          status[slot].state <= SLOT_WRITING;
          status[slot].good  <= 1'b0;
        end
        if (open_x1 && (target_x1 == 1'(slot))) begin
          status[slot].used <= 1'b0;
        end else if (reader_slots_select_r0 && (reader_slots_slot_r0 == 1'(slot))) begin
          status[slot].used <= 1'b1;
        end
      end
    end
  end

  // slot contents
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
      for (int word = 0; word < NUM_TRACKS; word++) begin
        if (write_x1 && (target_x1 == 1'(slot)) &&
            (track_rx_slot_x1.position == TRACK_INDEX_W'(word))) begin
          track_hold[slot][word] <= track_rx_slot_x1.payload[TRACK_W-1:0];
        end
      end
      if (write_x1 && (target_x1 == 1'(slot)) && (track_rx_slot_x1.position == '0)) begin
        vertex_hold[slot] <= '{
            z: track_rx_slot_x1.payload[VERTEX_Z_LSB+:Z_W],
            valid: track_rx_slot_x1.payload[VERTEX_VALID_BIT]
        };
      end
      for (int nibble = 0; nibble < TICK_NIBBLES; nibble++) begin
        if (write_x1 && (target_x1 == 1'(slot)) &&
            (track_rx_slot_x1.position == POSITION_W'(SB_TICK_FIRST + nibble))) begin
          tick_hold[slot][TICK_NIBBLES-1-nibble] <= track_rx_slot_x1.sideband;
        end
      end
    end
  end

  // lost frames
  // A good frame that no pass has read is lost when the next frame starts over it, unless a
  // pass selects it in that same cycle and reads it ahead of the new frame.
  assign unused_x1 = open_x1 && (status[turn].state == SLOT_COMPLETE) && status[turn].good &&
      !status[turn].used && !(reader_slots_select_r0 && (reader_slots_slot_r0 == turn));

  assign front_ctrl_slot_events = '{dropped: drop_x1, unused: unused_x1};

  // read port
  assign slots_reader_track_r0 = track_hold[reader_slots_slot_r0][reader_slots_word_r0];
  assign slots_reader_vertex_r0 = vertex_hold[reader_slots_slot_r0];

  always_comb begin
    for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
      slots_reader_tick[slot] = tick_hold[slot];
    end
  end

  assign front_ctrl_slot_status = status;
  assign front_ctrl_turn = turn;

endmodule
