module wv_pf_front_checker
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::TICK_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_bdt_pkg::POSITION_W;
  import wv_bdt_pkg::slot_t;
  import wv_bdt_pkg::frame_end_t;
  import wv_pf_pkg::*;
#(
    parameter int unsigned TRACK_WAIT = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input slot_t                              calo_rx_slot_x1,
    input frame_end_t                         calo_rx_end_x1,
    input slot_t                              track_rx_slot_x1,
    input frame_end_t                         track_rx_end_x1,
    input pass_cfg_t                          ctrl_front_cfg,
    input object_t      [    NUM_OBJECTS-1:0] front_core_objects,
    input pass_track_t                        front_core_track_r1,
    input vertex_t                            front_core_vertex,
    input pass_cfg_t                          front_core_cfg,
    input logic                               front_framer_start_r1,
    input pass_header_t                       front_framer_header_r1,
    input calo_events_t                       front_ctrl_calo_events,
    input slot_events_t                       front_ctrl_slot_events,
    input pass_events_t                       front_ctrl_pass_events,
    input slot_status_t [NUM_TRACK_SLOTS-1:0] front_ctrl_slot_status,
    input logic                               front_ctrl_turn,
    input logic                               reader_slots_busy_r0,
    input logic                               reader_slots_slot_r0,
    input logic         [  TRACK_INDEX_W-1:0] reader_slots_word_r0
);

  localparam int unsigned TICK_NIBBLES = TICK_W / SIDEBAND_W;
  localparam logic [TRACK_INDEX_W-1:0] LAST_TRACK = TRACK_INDEX_W'(NUM_TRACKS - 1);
  localparam int unsigned READ_IDLE = NUM_TRACKS;
  localparam int unsigned READ_COUNT_W = $clog2(NUM_TRACKS + 1);

  // flag bit b is bit b % 4 of the sideband of word 7 - b / 4
  localparam int unsigned LANE_ERROR_WORD = 7 - IN_FLAG_LANE_ERROR / SIDEBAND_W;
  localparam int unsigned UPSTREAM_WORD = 7 - IN_FLAG_UPSTREAM_ERROR / SIDEBAND_W;

  // a track outcome in cycles p - 17 to p - 1 flags the pass
  localparam longint unsigned ERROR_AGE_MAX = WORDS_PER_FRAME + 1;

  typedef struct packed {
    object_t [NUM_OBJECTS-1:0] objects;
    logic [TICK_W-1:0]         tick;
    logic                      lane_error;
    logic                      upstream;
  } calo_frame_t;

  typedef struct packed {
    track_t [NUM_TRACKS-1:0] tracks;
    vertex_t                 vertex;
    logic [TICK_W-1:0]       tick;
  } track_frame_t;

  typedef struct packed {
    logic              due;
    logic [TICK_W-1:0] tick;
    logic              lane_error;
    logic              error;
  } pass_due_t;

  function automatic logic objects_agree(input object_t [NUM_OBJECTS-1:0] seen,
                                         input object_t [NUM_OBJECTS-1:0] expected);
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      if (seen[i].valid !== expected[i].valid) return 1'b0;
      if (expected[i].valid && (seen[i] !== expected[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic any_valid(input object_t [NUM_OBJECTS-1:0] objects);
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      if (objects[i].valid !== 1'b0) return 1'b1;
    end
    return 1'b0;
  endfunction

  longint unsigned now;

  calo_frame_t calo_taken;
  calo_frame_t calo_next;
  logic calo_bad;
  logic calo_error;
  object_t [NUM_OBJECTS-1:0] calo_masked;
  object_t [NUM_OBJECTS-1:0] calo_shown;
  logic calo_known;

  pass_due_t due_now;
  pass_due_t pass_r0;

  track_frame_t track_taken;
  track_frame_t track_next;
  logic track_start;
  logic track_good;
  logic expect_drop;
  logic expect_open;
  logic expect_unused;
  logic frame_open;
  logic frame_slot;
  logic write_now;
  logic write_slot;

  slot_state_e [NUM_TRACK_SLOTS-1:0] model_state;
  logic [NUM_TRACK_SLOTS-1:0] model_good;
  logic [NUM_TRACK_SLOTS-1:0] model_used;
  track_frame_t [NUM_TRACK_SLOTS-1:0] model_frame;
  logic model_turn;
  logic model_last;

  logic [NUM_TRACK_SLOTS-1:0] model_match;
  logic matched;
  logic missing;
  logic select;

  logic [READ_COUNT_W-1:0] read_count;
  logic read_slot;
  logic read_match;
  track_t [NUM_TRACKS-1:0] read_tracks;
  logic running_now;
  logic busy_now;
  logic slot_now;
  logic [TRACK_INDEX_W-1:0] offset_now;
  track_t track_now;

  logic bad_last_seen;
  logic bad_prev_seen;
  longint unsigned bad_last;
  longint unsigned bad_prev;
  logic error_window;

  logic expect_valid_r1;
  logic expect_first_r1;
  logic [TRACK_INDEX_W-1:0] expect_index_r1;
  track_t expect_track_r1;
  vertex_t expect_vertex_r1;
  pass_cfg_t expect_cfg_r1;
  pass_header_t expect_header_r1;
  logic pass_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= 0;
    end else begin
      now <= now + 1;
    end
  end

  // calo frame as taken, words a back-dated start skipped as zero
  always_comb begin
    calo_next = calo_rx_slot_x1.first ? '0 : calo_taken;
    if (calo_rx_slot_x1.position < POSITION_W'(NUM_JETS)) begin
      calo_next.objects[calo_rx_slot_x1.position] = '{
          valid: calo_rx_slot_x1.payload[JET_VALID_BIT],
          row: calo_rx_slot_x1.payload[JET_ROW_LSB+:ROW_W],
          col: calo_rx_slot_x1.payload[JET_COL_LSB+:COL_W],
          energy: calo_rx_slot_x1.payload[JET_VALUE_LSB+:J_W]
      };
    end else begin
      calo_next.objects[calo_rx_slot_x1.position] = '{
          valid: calo_rx_slot_x1.payload[EG_VALID_BIT],
          row: calo_rx_slot_x1.payload[EG_ROW_LSB+:ROW_W],
          col: calo_rx_slot_x1.payload[EG_COL_LSB+:COL_W],
          energy: ENERGY_W'(calo_rx_slot_x1.payload[EG_G_LSB+:G_W])
      };
    end
    if (calo_rx_slot_x1.position < POSITION_W'(TICK_NIBBLES)) begin
      calo_next.tick[TICK_W-1-SIDEBAND_W*calo_rx_slot_x1.position-:SIDEBAND_W] =
          calo_rx_slot_x1.sideband;
    end
    if (calo_rx_slot_x1.position == POSITION_W'(UPSTREAM_WORD)) begin
      calo_next.upstream = calo_rx_slot_x1.sideband[IN_FLAG_UPSTREAM_ERROR%SIDEBAND_W];
    end
    if (calo_rx_slot_x1.position == POSITION_W'(LANE_ERROR_WORD)) begin
      calo_next.lane_error = calo_rx_slot_x1.sideband[IN_FLAG_LANE_ERROR%SIDEBAND_W];
    end
  end

  always_ff @(posedge clk) begin
    if (calo_rx_slot_x1.in_frame) begin
      calo_taken <= calo_next;
    end
  end

  assign calo_bad = calo_rx_end_x1.crc_error || calo_rx_end_x1.framing_error ||
      calo_rx_end_x1.lane_id_error;
  assign calo_error = calo_bad || calo_next.upstream;

  always_comb begin
    calo_masked = calo_next.objects;
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      calo_masked[i].valid = calo_next.objects[i].valid && !calo_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      calo_known <= 1'b0;
    end else if (calo_rx_end_x1.valid) begin
      calo_known <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (calo_rx_end_x1.valid) begin
      calo_shown <= calo_masked;
    end
  end

  // passes due, W cycles after each calo outcome
  assign due_now = '{
          due: calo_rx_end_x1.valid,
          tick: calo_next.tick,
          lane_error: calo_next.lane_error,
          error: calo_error
      };

  if (TRACK_WAIT == 0) begin : g_no_wait
    assign pass_r0 = due_now;
  end else begin : g_wait
    pass_due_t [TRACK_WAIT-1:0] due_line;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        due_line <= '0;
      end else begin
        due_line[0] <= due_now;
        for (int i = 1; i < TRACK_WAIT; i++) begin
          due_line[i] <= due_line[i-1];
        end
      end
    end

    assign pass_r0 = due_line[TRACK_WAIT-1];
  end

  // track frame as taken
  always_comb begin
    track_next = track_rx_slot_x1.first ? '0 : track_taken;
    track_next.tracks[track_rx_slot_x1.position] = track_rx_slot_x1.payload[TRACK_W-1:0];
    if (track_rx_slot_x1.position == '0) begin
      track_next.vertex = '{
          z: track_rx_slot_x1.payload[VERTEX_Z_LSB+:Z_W],
          valid: track_rx_slot_x1.payload[VERTEX_VALID_BIT]
      };
    end
    if (track_rx_slot_x1.position < POSITION_W'(TICK_NIBBLES)) begin
      track_next.tick[TICK_W-1-SIDEBAND_W*track_rx_slot_x1.position-:SIDEBAND_W] =
          track_rx_slot_x1.sideband;
    end
  end

  always_ff @(posedge clk) begin
    if (track_rx_slot_x1.in_frame) begin
      track_taken <= track_next;
    end
  end

  // selection of the pass in cycle p
  always_comb begin
    for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
      model_match[slot] = (model_state[slot] == SLOT_COMPLETE) && model_good[slot] &&
          !model_used[slot] && (model_frame[slot].tick == pass_r0.tick);
    end
  end

  // a calo frame with an input error selects nothing
  assign matched = pass_r0.due && !pass_r0.error && (|model_match);
  assign missing = pass_r0.due && !pass_r0.error && !(|model_match);
  assign select  = (&model_match) ? model_last : model_match[1];

  // reads in cycles p to p + 15
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count <= READ_COUNT_W'(READ_IDLE);
      read_slot  <= 1'b0;
      read_match <= 1'b0;
    end else if (pass_r0.due) begin
      read_count <= READ_COUNT_W'(1);
      read_slot  <= select;
      read_match <= matched;
    end else if (read_count != READ_COUNT_W'(READ_IDLE)) begin
      read_count <= read_count + READ_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (pass_r0.due) begin
      read_tracks <= model_frame[select].tracks;
    end
  end

  assign running_now = pass_r0.due || (read_count != READ_COUNT_W'(READ_IDLE));
  assign busy_now = pass_r0.due ? matched : (running_now && read_match);
  assign slot_now = pass_r0.due ? select : read_slot;
  assign offset_now = pass_r0.due ? '0 : read_count[TRACK_INDEX_W-1:0];
  assign track_now = pass_r0.due ? (matched ? model_frame[select].tracks[0] : '0) :
      (read_match ? read_tracks[offset_now] : '0);

  // track slot rules
  assign track_start = track_rx_slot_x1.in_frame && track_rx_slot_x1.first;
  assign track_good = !(track_rx_end_x1.crc_error || track_rx_end_x1.framing_error ||
      track_rx_end_x1.lane_id_error);
  assign expect_drop = track_start && busy_now && (slot_now == model_turn) &&
      (offset_now < track_rx_slot_x1.position);
  assign expect_open = track_start && !expect_drop;
  assign expect_unused = expect_open && (model_state[model_turn] == SLOT_COMPLETE) &&
      model_good[model_turn] && !model_used[model_turn] && !(matched && (select == model_turn));
  assign write_now = expect_open || (frame_open && track_rx_slot_x1.in_frame);
  assign write_slot = expect_open ? model_turn : frame_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_turn  <= 1'b0;
      model_last  <= 1'b0;
      frame_open  <= 1'b0;
      frame_slot  <= 1'b0;
      model_state <= {NUM_TRACK_SLOTS{SLOT_EMPTY}};
      model_good  <= '0;
      model_used  <= '0;
    end else begin
      if (matched) begin
        model_used[select] <= 1'b1;
      end
      if (expect_open) begin
        model_turn              <= !model_turn;
        model_last              <= model_turn;
        frame_slot              <= model_turn;
        frame_open              <= !track_rx_end_x1.valid;
        model_state[model_turn] <= track_rx_end_x1.valid ? SLOT_COMPLETE : SLOT_WRITING;
        model_good[model_turn]  <= track_rx_end_x1.valid && track_good;
        model_used[model_turn]  <= 1'b0;
      end else if (frame_open && track_rx_end_x1.valid) begin
        frame_open              <= 1'b0;
        model_state[frame_slot] <= SLOT_COMPLETE;
        model_good[frame_slot]  <= track_good;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_now && track_rx_end_x1.valid) begin
      model_frame[write_slot] <= track_next;
    end
  end

  // track input error window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_last_seen <= 1'b0;
      bad_prev_seen <= 1'b0;
      bad_last      <= 0;
      bad_prev      <= 0;
    end else if (track_rx_end_x1.valid && !track_good) begin
      bad_last_seen <= 1'b1;
      bad_prev_seen <= bad_last_seen;
      bad_last      <= now;
      bad_prev      <= bad_last;
    end
  end

  assign error_window = (bad_last_seen && (bad_last < now) && (bad_last + ERROR_AGE_MAX >= now)) ||
      (bad_prev_seen && (bad_prev < now) && (bad_prev + ERROR_AGE_MAX >= now));

  // outputs expected in p + 1 + j
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_r1 <= 1'b0;
      expect_first_r1 <= 1'b0;
      pass_seen       <= 1'b0;
    end else begin
      expect_valid_r1 <= running_now;
      expect_first_r1 <= pass_r0.due;
      if (pass_r0.due) begin
        pass_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    expect_index_r1 <= offset_now;
    expect_track_r1 <= track_now;
    if (pass_r0.due) begin
      expect_vertex_r1 <= matched ? model_frame[select].vertex : '0;
      expect_cfg_r1 <= ctrl_front_cfg;
      expect_header_r1 <= '{
          tick: pass_r0.tick,
          out_lane_id: ctrl_front_cfg.out_lane_id,
          lane_error: pass_r0.lane_error,
          calo_error: pass_r0.error,
          track_missing: missing,
          track_error: missing && error_window,
          no_vertex: matched && !model_frame[select].vertex.valid
      };
    end
  end

  // objects
  a_objects :
  assert property (@(posedge clk) disable iff (!rst_n) calo_known |-> objects_agree(
      front_core_objects, calo_shown
  ))
  else $error("front objects differ from the last calo frame");

  a_objects_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !calo_known |-> !any_valid(
      front_core_objects
  ))
  else $error("front objects valid before the first calo frame");

  a_upstream_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_ctrl_calo_events.upstream_error ==
      (calo_rx_end_x1.valid && !calo_bad && calo_next.upstream))
  else $error("front upstream error event wrong");

  // pass start
  a_pass_after_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      calo_rx_end_x1.valid |-> ##(TRACK_WAIT + 1) front_framer_start_r1)
  else $error("front pass does not start W cycles after the calo outcome");

  a_pass_only_after_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) front_framer_start_r1 == expect_first_r1)
  else $error("front pass start without a calo outcome W cycles before");

  a_passes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_framer_start_r1 |=> !front_framer_start_r1 [* (NUM_TRACKS - 1)])
  else $error("front passes closer than 16 cycles");

  // tracks to the core
  a_track_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_framer_start_r1 |-> front_core_track_r1.valid && front_core_track_r1.first &&
      (front_core_track_r1.index == '0))
  else $error("front track 0 not with the pass start");

  a_track_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_core_track_r1.valid && (front_core_track_r1.index != LAST_TRACK) |=>
      front_core_track_r1.valid && !front_core_track_r1.first &&
      (front_core_track_r1.index == $past(
      front_core_track_r1.index
  ) + TRACK_INDEX_W'(1)))
  else $error("front tracks of a pass not on consecutive cycles");

  a_track_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_core_track_r1.valid && (front_core_track_r1.index == LAST_TRACK) |=>
      !front_core_track_r1.valid || front_core_track_r1.first)
  else $error("front pass longer than 16 tracks");

  a_track_valid :
  assert property (@(posedge clk) disable iff (!rst_n) front_core_track_r1.valid == expect_valid_r1)
  else $error("front track valid outside a pass");

  a_track_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_r1 |-> (front_core_track_r1.first == expect_first_r1) &&
      (front_core_track_r1.index == expect_index_r1) &&
      (front_core_track_r1.track === expect_track_r1))
  else $error("front track %0d differs from the frame written", expect_index_r1);

  // vertex, settings and header, held from p + 1 to the next pass start
  a_vertex :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_framer_start_r1 |-> front_core_vertex === expect_vertex_r1)
  else $error("front vertex differs from the frame read");

  a_vertex_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_seen && !front_framer_start_r1 |-> $stable(
      front_core_vertex
  ))
  else $error("front vertex changes inside a pass");

  a_cfg :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_framer_start_r1 |-> front_core_cfg === expect_cfg_r1)
  else $error("front settings not those of the pass start");

  a_cfg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_seen && !front_framer_start_r1 |-> $stable(
      front_core_cfg
  ))
  else $error("front settings change inside a pass");

  a_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_framer_start_r1 |-> front_framer_header_r1 === expect_header_r1)
  else $error("front header wrong: %h, expected %h", front_framer_header_r1, expect_header_r1);

  a_header_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_framer_start_r1 |->
      (!front_framer_header_r1.track_error || front_framer_header_r1.track_missing) &&
      !(front_framer_header_r1.track_missing && front_framer_header_r1.no_vertex) &&
      (!front_framer_header_r1.calo_error || !(front_framer_header_r1.track_missing ||
      front_framer_header_r1.track_error || front_framer_header_r1.no_vertex)))
  else $error("front header flags contradict each other: %h", front_framer_header_r1);

  // the header is held through the 16 tracks of its pass
  a_calo_error_reads_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_core_track_r1.valid && front_framer_header_r1.calo_error |->
      (front_core_track_r1.track == '0) && (front_core_vertex == '0))
  else $error("front pass of a calo input error reads a track slot");

  // events
  a_pass_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      (front_ctrl_pass_events.missing == missing) &&
      (front_ctrl_pass_events.no_vertex == (matched && !model_frame[select].vertex.valid)))
  else $error("front pass events wrong");

  a_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_ctrl_slot_events.dropped == expect_drop)
  else $error("front dropped event wrong");

  a_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_ctrl_slot_events.unused == expect_unused)
  else $error("front unused event wrong");

  // slot states and turn
  a_turn :
  assert property (@(posedge clk) disable iff (!rst_n) front_ctrl_turn == model_turn)
  else $error("front turn wrong");

  a_turn_moves :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      front_ctrl_turn
  ) |-> $past(
      track_start && !front_ctrl_slot_events.dropped
  ))
  else $error("front turn moves without a frame written");

  for (genvar slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin : g_slot
    a_status :
    assert property (@(posedge clk) disable iff (!rst_n)
        (front_ctrl_slot_status[slot].state == model_state[slot]) &&
        (front_ctrl_slot_status[slot].good == model_good[slot]) &&
        (front_ctrl_slot_status[slot].used == model_used[slot]))
    else $error("front slot %0d status wrong", slot);

    a_writing_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        (front_ctrl_slot_status[slot].state == SLOT_WRITING) |=>
        (front_ctrl_slot_status[slot].state inside {SLOT_WRITING, SLOT_COMPLETE}))
    else $error("front slot %0d leaves being written other than complete", slot);

    a_never_empty_again :
    assert property (@(posedge clk) disable iff (!rst_n)
        (front_ctrl_slot_status[slot].state != SLOT_EMPTY) |=>
        (front_ctrl_slot_status[slot].state != SLOT_EMPTY))
    else $error("front slot %0d empty without reset", slot);

    a_writing_at_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        (front_ctrl_slot_status[slot].state != SLOT_WRITING) ##1
        (front_ctrl_slot_status[slot].state == SLOT_WRITING) |-> $past(
        track_start
    ))
    else $error("front slot %0d being written without a frame start", slot);

    a_write_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        track_start && !front_ctrl_slot_events.dropped && (front_ctrl_turn == 1'(slot)) &&
        !track_rx_end_x1.valid |=>
        (front_ctrl_slot_status[slot].state == SLOT_WRITING) &&
        !front_ctrl_slot_status[slot].good && !front_ctrl_slot_status[slot].used)
    else $error("front slot %0d not shown being written, unread, after a frame start", slot);

    a_start_on_last_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        track_start && !front_ctrl_slot_events.dropped && (front_ctrl_turn == 1'(slot)) &&
        track_rx_end_x1.valid |=>
        (front_ctrl_slot_status[slot].state == SLOT_COMPLETE) &&
        (front_ctrl_slot_status[slot].good == $past(
        track_good
    )) && !front_ctrl_slot_status[slot].used)
    else $error("front slot %0d not complete after a frame that starts on its last word", slot);

    a_complete_at_outcome :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        front_ctrl_slot_status[slot].state
    ) && (front_ctrl_slot_status[slot].state == SLOT_COMPLETE) |-> $past(
        track_rx_end_x1.valid
    ))
    else $error("front slot %0d complete without an outcome", slot);
  end

  // reads and writes of a slot
  a_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reader_slots_busy_r0 == busy_now) &&
      (busy_now -> (reader_slots_slot_r0 == slot_now) && (reader_slots_word_r0 == offset_now)))
  else $error("front reader not at the word of the pass");

  a_write_behind_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_now && busy_now && (write_slot == slot_now) |->
      (track_rx_slot_x1.position <= offset_now))
  else $error("front write lands in a slot under read before the read of its word");

endmodule

bind wv_pf_front wv_pf_front_checker #(
    .TRACK_WAIT(TRACK_WAIT)
) u_front_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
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
    .front_ctrl_turn       (front_ctrl_turn),
    .reader_slots_busy_r0  (reader_slots_busy_r0),
    .reader_slots_slot_r0  (reader_slots_slot_r0),
    .reader_slots_word_r0  (reader_slots_word_r0)
);
