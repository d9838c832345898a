module wv_pf_formal_props_checker
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::PAYLOAD_W;
  import wv_pkg::TICK_W;
  import wv_pkg::FLAGS_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pkg::SB_TICK_FIRST;
  import wv_pkg::SB_FLAGS_FIRST;
  import wv_pkg::SB_CRC_FIRST;
  import wv_pkg::CRC_W;
  import wv_pkg::CRC_MSG_W;
  import wv_pkg::CRC_POLY;
  import wv_pkg::CRC_INIT;
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_bdt_pkg::POSITION_W;
  import wv_bdt_pkg::frame_end_t;
  import wv_pf_pkg::*;
#(
    parameter int unsigned TRACK_WAIT = 8
) (
    input logic                               clk,
    input logic                               rst_sync_n,
    input logic                               calo_rx_valid,
    input logic         [         DATA_W-1:0] calo_rx_data,
    input logic         [     SIDEBAND_W-1:0] calo_rx_sideband,
    input frame_end_t                         calo_rx_end_x1,
    input logic                               track_rx_valid,
    input logic         [         DATA_W-1:0] track_rx_data,
    input logic         [     SIDEBAND_W-1:0] track_rx_sideband,
    input frame_end_t                         track_rx_end_x1,
    input logic                               psel,
    input logic                               penable,
    input logic                               pwrite,
    input logic         [     APB_ADDR_W-1:0] paddr,
    input logic         [     APB_DATA_W-1:0] pwdata,
    input logic                               pready,
    input logic                               reader_select,
    input logic                               reader_slot,
    input pass_events_t                       pass_events,
    input slot_status_t [NUM_TRACK_SLOTS-1:0] slot_status,
    input logic                               turn,
    input pass_track_t                        core_track_r1,
    input vertex_t                            core_vertex,
    input logic                               framer_start_r1,
    input pass_header_t                       framer_header_r1,
    input charged_out_t                       charged_r7,
    input logic                               final_valid,
    input logic         [ OBJECT_INDEX_W-1:0] final_index,
    input logic                               tx_valid,
    input logic         [         DATA_W-1:0] tx_data,
    input logic         [     SIDEBAND_W-1:0] tx_sideband
);

  /*verilator no_inline_module*/

  localparam int unsigned LATENCY = latency(TRACK_WAIT);
  localparam int unsigned DUE_W = LATENCY + WORDS_PER_FRAME - 1;
  localparam int unsigned START_AGE = TRACK_WAIT + 1;
  localparam int unsigned CHARGED_AGE = START_AGE + STAGE_CHARGED_OUT - 1;
  localparam int unsigned NEUTRAL_AGE = START_AGE + HANDOFF_CYCLE + 5;
  localparam int unsigned HEADER_AGE = LATENCY - START_AGE;
  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(WORDS_PER_FRAME - 1);
  localparam logic [POSITION_W:0] NO_FRAME_BEFORE = (POSITION_W + 1)'(WORDS_PER_FRAME);
  localparam logic [TRACK_INDEX_W-1:0] LAST_TRACK = TRACK_INDEX_W'(NUM_TRACKS - 1);
  localparam int unsigned TICK_NIBBLES = TICK_W / SIDEBAND_W;
  localparam int unsigned FLAGS_LAST = SB_FLAGS_FIRST + FLAGS_W / SIDEBAND_W - 1;
  localparam logic [POSITION_W-1:0] UPSTREAM_POSITION =
      POSITION_W'(FLAGS_LAST - IN_FLAG_UPSTREAM_ERROR / SIDEBAND_W);
  localparam logic [POSITION_W-1:0] LANE_ERROR_POSITION =
      POSITION_W'(FLAGS_LAST - IN_FLAG_LANE_ERROR / SIDEBAND_W);
  localparam int unsigned ERROR_WINDOW = WORDS_PER_FRAME + 1;
  localparam int unsigned CRC_WORDS = WORDS_PER_FRAME - SB_CRC_FIRST;
  localparam int unsigned BAD_AGE_W = $clog2(ERROR_WINDOW + 2);
  localparam logic [BAD_AGE_W-1:0] BAD_AGE_NONE = BAD_AGE_W'(ERROR_WINDOW + 1);

  typedef struct packed {
    logic                  running;
    logic [POSITION_W-1:0] next_position;
    logic [POSITION_W:0]   since_last_slot;
  } lane_t;

  typedef struct packed {
    logic              due;
    logic [TICK_W-1:0] tick;
    logic              lane_error;
    logic              error;
  } pass_due_t;

  function automatic logic [CRC_W-1:0] crc_of(input logic [CRC_W-1:0] crc_in,
                                              input logic [CRC_MSG_W-1:0] block);
    logic [CRC_W-1:0] value;
    value = crc_in;
    for (int i = CRC_MSG_W - 1; i >= 0; i--) begin
      value = {value[CRC_W-2:0], 1'b0} ^ ((value[CRC_W-1] ^ block[i]) ? CRC_POLY : '0);
    end
    return value;
  endfunction

  // frames on the pins, as the frame rules define them
  lane_t                  calo_lane;
  lane_t                  track_lane;
  logic                   calo_first;
  logic                   calo_slot;
  logic  [POSITION_W-1:0] calo_position;
  logic                   calo_taken;
  logic                   calo_last;
  logic                   track_first;
  logic                   track_slot;
  logic  [POSITION_W-1:0] track_position;
  logic                   track_taken;

  logic  [POSITION_W-1:0] calo_index;
  logic  [POSITION_W-1:0] track_index;

  assign calo_index = calo_rx_data[DATA_W-1-:POSITION_W];
  assign calo_first = rst_sync_n && !calo_lane.running && calo_rx_valid &&
      ({1'b0, calo_index} < calo_lane.since_last_slot);
  assign calo_slot = calo_lane.running || calo_first;
  assign calo_position = calo_lane.running ? calo_lane.next_position : calo_index;
  assign calo_taken = calo_first ||
      (calo_lane.running && calo_rx_valid && (calo_index == calo_lane.next_position));
  assign calo_last = calo_slot && (calo_position == LAST_POSITION);

  assign track_index = track_rx_data[DATA_W-1-:POSITION_W];
  assign track_first = rst_sync_n && !track_lane.running && track_rx_valid &&
      ({1'b0, track_index} < track_lane.since_last_slot);
  assign track_slot = track_lane.running || track_first;
  assign track_position = track_lane.running ? track_lane.next_position : track_index;
  assign track_taken = track_first ||
      (track_lane.running && track_rx_valid && (track_index == track_lane.next_position));

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      calo_lane  <= '{running: 1'b0, next_position: '0, since_last_slot: NO_FRAME_BEFORE};
      track_lane <= '{running: 1'b0, next_position: '0, since_last_slot: NO_FRAME_BEFORE};
    end else begin
      calo_lane.running <= calo_slot && !calo_last;
      calo_lane.next_position <= calo_position + 1'b1;
      if (calo_last) begin
        calo_lane.since_last_slot <= 1;
      end else if (calo_lane.since_last_slot != NO_FRAME_BEFORE) begin
        calo_lane.since_last_slot <= calo_lane.since_last_slot + 1'b1;
      end
      track_lane.running <= track_slot && (track_position != LAST_POSITION);
      track_lane.next_position <= track_position + 1'b1;
      if (track_slot && (track_position == LAST_POSITION)) begin
        track_lane.since_last_slot <= 1;
      end else if (track_lane.since_last_slot != NO_FRAME_BEFORE) begin
        track_lane.since_last_slot <= track_lane.since_last_slot + 1'b1;
      end
    end
  end

  // fixed latency: output word w of a calo frame is due in c + L + w
  logic [DUE_W-1:0] due;
  logic word_due;
  logic [POSITION_W-1:0] word_due_index;
  logic [POSITION_W-1:0] tx_index;
  logic charged_due;
  logic [TRACK_INDEX_W-1:0] charged_due_index;
  logic neutral_due;
  logic [OBJECT_INDEX_W-1:0] neutral_due_index;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      due <= '0;
    end else begin
      due <= {due[DUE_W-2:0], calo_last};
    end
  end

  always_comb begin
    word_due = 1'b0;
    word_due_index = '0;
    for (int word = 0; word < WORDS_PER_FRAME; word++) begin
      if (due[LATENCY-1+word]) begin
        word_due = 1'b1;
        word_due_index = POSITION_W'(word);
      end
    end
    charged_due = 1'b0;
    charged_due_index = '0;
    for (int track = 0; track < NUM_TRACKS; track++) begin
      if (due[CHARGED_AGE+track]) begin
        charged_due = 1'b1;
        charged_due_index = TRACK_INDEX_W'(track);
      end
    end
    neutral_due = 1'b0;
    neutral_due_index = '0;
    for (int object = 0; object < NUM_OBJECTS; object++) begin
      if (due[NEUTRAL_AGE+object]) begin
        neutral_due = 1'b1;
        neutral_due_index = OBJECT_INDEX_W'(object);
      end
    end
  end

  assign tx_index = tx_data[DATA_W-1-:POSITION_W];

  // A run from a random start has taken no reset edge before its first clock edge, so the
  // output is checked from the edge after the first one in reset.
  logic reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_sync_n) reset_seen <= 1'b1;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_sync_n |-> !tx_valid)
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("tx_valid high in reset");
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      calo_last |-> ##LATENCY tx_valid && (tx_index == '0))
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("output word 0 not on the pins %0d cycles after a calo word-15 slot", LATENCY);
  end

  a_words_in_order :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      tx_valid && (tx_index != LAST_POSITION) |=> tx_valid && (tx_index == $past(
      tx_index
  ) + 1'b1))
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("output frame interrupted or out of order");
  end

  a_only_due_words :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      tx_valid |-> word_due && (tx_index == word_due_index))
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("output word %0d that no calo frame is due to send", $sampled(tx_index));
  end

  a_framer_inputs :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      (framer_start_r1 == due[START_AGE]) && (charged_r7.valid == charged_due) &&
      (!charged_due || (charged_r7.index == charged_due_index)) &&
      (final_valid == neutral_due) && (!neutral_due || (final_index == neutral_due_index)))
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("pass start, charged or neutral candidate off the schedule of its calo frame");
  end

  // words as taken, one cycle after the pins, zero where not taken
  logic calo_slot_x1;
  logic calo_first_x1;
  logic [POSITION_W-1:0] calo_position_x1;
  logic [SIDEBAND_W-1:0] calo_sideband_x1;
  logic track_slot_x1;
  logic track_first_x1;
  logic track_taken_x1;
  logic [POSITION_W-1:0] track_position_x1;
  logic [PAYLOAD_W-1:0] track_payload_x1;
  logic [SIDEBAND_W-1:0] track_sideband_x1;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      calo_slot_x1   <= 1'b0;
      calo_first_x1  <= 1'b0;
      track_slot_x1  <= 1'b0;
      track_first_x1 <= 1'b0;
    end else begin
      calo_slot_x1   <= calo_slot;
      calo_first_x1  <= calo_first;
      track_slot_x1  <= track_slot;
      track_first_x1 <= track_first;
    end
  end

  always_ff @(posedge clk) begin
    calo_position_x1  <= calo_position;
    calo_sideband_x1  <= calo_taken ? calo_rx_sideband : '0;
    track_position_x1 <= track_position;
    track_taken_x1    <= track_taken;
    track_payload_x1  <= track_taken ? track_rx_data[PAYLOAD_W-1:0] : '0;
    track_sideband_x1 <= track_taken ? track_rx_sideband : '0;
  end

  // calo tick and flags as taken, words a back-dated start skipped as zero
  logic [TICK_W-1:0] calo_tick;
  logic [TICK_W-1:0] calo_tick_next;
  logic calo_upstream;
  logic calo_upstream_next;
  logic calo_lane_error;
  logic calo_lane_error_next;

  always_comb begin
    calo_tick_next = calo_first_x1 ? '0 : calo_tick;
    calo_upstream_next = !calo_first_x1 && calo_upstream;
    calo_lane_error_next = !calo_first_x1 && calo_lane_error;
    for (int nibble = 0; nibble < TICK_NIBBLES; nibble++) begin
      if (calo_position_x1 == POSITION_W'(SB_TICK_FIRST + nibble)) begin
        calo_tick_next[TICK_W-1-SIDEBAND_W*nibble-:SIDEBAND_W] = calo_sideband_x1;
      end
    end
    if (calo_position_x1 == UPSTREAM_POSITION) begin
      calo_upstream_next = calo_sideband_x1[IN_FLAG_UPSTREAM_ERROR%SIDEBAND_W];
    end
    if (calo_position_x1 == LANE_ERROR_POSITION) begin
      calo_lane_error_next = calo_sideband_x1[IN_FLAG_LANE_ERROR%SIDEBAND_W];
    end
  end

  always_ff @(posedge clk) begin
    if (calo_slot_x1) begin
      calo_tick       <= calo_tick_next;
      calo_upstream   <= calo_upstream_next;
      calo_lane_error <= calo_lane_error_next;
    end
  end

  // pass of each calo frame in p = c + W + 1
  pass_due_t due_now;
  pass_due_t pass;

  assign due_now = '{
          due: calo_rx_end_x1.valid,
          tick: calo_tick_next,
          lane_error: calo_lane_error_next,
          error:
          calo_rx_end_x1.crc_error
          ||
          calo_rx_end_x1.framing_error
          ||
          calo_rx_end_x1.lane_id_error
          ||
          calo_upstream_next
      };

  if (TRACK_WAIT == 0) begin : g_no_wait
    assign pass = due_now;
  end else begin : g_wait
    pass_due_t pass_line[TRACK_WAIT];

    always_ff @(posedge clk or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        for (int stage = 0; stage < TRACK_WAIT; stage++) begin
          pass_line[stage] <= '0;
        end
      end else begin
        pass_line[0] <= due_now;
        for (int stage = 1; stage < TRACK_WAIT; stage++) begin
          pass_line[stage] <= pass_line[stage-1];
        end
      end
    end

    assign pass = pass_line[TRACK_WAIT-1];
  end

  // track slots: turn, drop rule, states and contents
  slot_state_e [NUM_TRACK_SLOTS-1:0] model_state;
  logic [NUM_TRACK_SLOTS-1:0] model_good;
  logic [NUM_TRACK_SLOTS-1:0] model_used;
  logic model_turn;
  track_t model_track[NUM_TRACK_SLOTS][NUM_TRACKS];
  vertex_t model_vertex[NUM_TRACK_SLOTS];
  logic [TICK_W-1:0] model_tick[NUM_TRACK_SLOTS];

  logic [NUM_TRACK_SLOTS-1:0] match;
  logic any_match;
  logic missing;
  logic select;

  logic read_active;
  logic [TRACK_INDEX_W-1:0] read_count;
  logic read_held_slot;
  logic read_held_match;
  logic reading;
  logic [TRACK_INDEX_W-1:0] read_word;
  logic read_slot;
  logic read_match;
  logic busy;

  logic frame_start;
  logic frame_drop;
  logic frame_open;
  logic frame_written;
  logic frame_slot;
  logic write;
  logic write_slot;
  logic track_broken;
  logic track_broken_next;
  logic frame_good;
  logic close;

  always_comb begin
    for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
      match[slot] = (model_state[slot] == SLOT_COMPLETE) && model_good[slot] &&
          !model_used[slot] && (model_tick[slot] == pass.tick);
    end
  end

  assign any_match = pass.due && !pass.error && (|match);
  assign missing = pass.due && !pass.error && !(|match);
  assign select = (&match) ? !model_turn : match[1];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      read_active     <= 1'b0;
      read_count      <= '0;
      read_held_slot  <= 1'b0;
      read_held_match <= 1'b0;
    end else if (pass.due) begin
      read_active     <= 1'b1;
      read_count      <= TRACK_INDEX_W'(1);
      read_held_slot  <= select;
      read_held_match <= any_match;
    end else if (read_active) begin
      read_active <= read_count != LAST_TRACK;
      read_count  <= read_count + 1'b1;
    end
  end

  assign reading = pass.due || read_active;
  assign read_word = pass.due ? '0 : read_count;
  assign read_slot = pass.due ? select : read_held_slot;
  assign read_match = pass.due ? any_match : read_held_match;
  assign busy = reading && read_match;

  assign frame_start = track_slot_x1 && track_first_x1;
  assign frame_drop = frame_start && busy && (read_slot == model_turn) &&
      (read_word < track_position_x1);
  assign frame_open = frame_start && !frame_drop;
  assign write = track_slot_x1 && (frame_start ? frame_open : frame_written);
  assign write_slot = frame_start ? model_turn : frame_slot;
  assign track_broken_next = frame_start ? (track_position_x1 != '0) :
      (track_broken || !track_taken_x1);
  assign frame_good = !(track_broken_next || track_rx_end_x1.crc_error ||
                        track_rx_end_x1.lane_id_error);
  assign close = write && track_rx_end_x1.valid;

  always_ff @(posedge clk) begin
    if (track_slot_x1) begin
      track_broken <= track_broken_next;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      frame_written <= 1'b0;
      frame_slot    <= 1'b0;
      model_turn    <= 1'b0;
      model_state   <= {NUM_TRACK_SLOTS{SLOT_EMPTY}};
      model_good    <= '0;
      model_used    <= '0;
    end else begin
      if (frame_start) begin
        frame_written <= frame_open;
        frame_slot    <= model_turn;
      end
      if (frame_open) begin
        model_turn <= !model_turn;
      end
      for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
        if (close && (write_slot == 1'(slot))) begin
          model_state[slot] <= SLOT_COMPLETE;
          model_good[slot]  <= frame_good;
        end else if (frame_open && (model_turn == 1'(slot))) begin
          model_state[slot] <= SLOT_WRITING;
          model_good[slot]  <= 1'b0;
        end
        if (frame_open && (model_turn == 1'(slot))) begin
          model_used[slot] <= 1'b0;
        end else if (any_match && (select == 1'(slot))) begin
          model_used[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      model_track[write_slot][track_position_x1] <= track_payload_x1[TRACK_W-1:0];
      if (track_position_x1 == '0) begin
        model_vertex[write_slot] <= '{
            z: track_payload_x1[VERTEX_Z_LSB+:Z_W],
            valid: track_payload_x1[VERTEX_VALID_BIT]
        };
      end
      for (int nibble = 0; nibble < TICK_NIBBLES; nibble++) begin
        if (track_position_x1 == POSITION_W'(SB_TICK_FIRST + nibble)) begin
          model_tick[write_slot][TICK_W-1-SIDEBAND_W*nibble-:SIDEBAND_W] <= track_sideband_x1;
        end
      end
    end
  end

  a_select :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      (reader_select == any_match) && (!any_match || (reader_slot == select)) &&
      (pass_events.missing == missing))
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("pass selects slot %0d (select %b), the slot rules give slot %0d (match %b)",
           $sampled(reader_slot), $sampled(reader_select), $sampled(select), $sampled(any_match));
  end

  a_selected_frame :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      reader_select |-> (model_state[reader_slot] == SLOT_COMPLETE) && model_good[reader_slot] &&
      !model_used[reader_slot] && (model_tick[reader_slot] == pass.tick))
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("pass reads slot %0d that is not complete, good, unread and of tick %h",
           $sampled(reader_slot), $sampled(pass.tick));
  end

  a_no_early_write :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      !(write && busy && (write_slot == read_slot) && (track_position_x1 > read_word)))
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("track word %0d lands in slot %0d before the read of that word",
           $sampled(track_position_x1), $sampled(write_slot));
  end

  a_slot_status :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      (turn == model_turn) && (slot_status[0].state == model_state[0]) &&
      (slot_status[1].state == model_state[1]) && (slot_status[0].good == model_good[0]) &&
      (slot_status[1].good == model_good[1]) && (slot_status[0].used == model_used[0]) &&
      (slot_status[1].used == model_used[1]))
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("track slot states or turn differ from the slot rules");
  end

  // tracks and vertex that the reader hands to the pass core one cycle later
  logic expect_valid_r1;
  logic expect_first_r1;
  logic expect_start_r1;
  logic [TRACK_INDEX_W-1:0] expect_index_r1;
  track_t expect_track_r1;
  logic vertex_known;
  vertex_t expect_vertex;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      expect_valid_r1 <= 1'b0;
      expect_first_r1 <= 1'b0;
      expect_start_r1 <= 1'b0;
      vertex_known    <= 1'b0;
    end else begin
      expect_valid_r1 <= reading;
      expect_first_r1 <= pass.due;
      expect_start_r1 <= pass.due;
      vertex_known    <= vertex_known || pass.due;
    end
  end

  always_ff @(posedge clk) begin
    expect_index_r1 <= read_word;
    expect_track_r1 <= read_match ? model_track[read_slot][read_word] : '0;
    if (pass.due) begin
      expect_vertex <= any_match ? model_vertex[select] : '0;
    end
  end

  a_track_read :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      (core_track_r1.valid == expect_valid_r1) && (!expect_valid_r1 ||
      ((core_track_r1.first == expect_first_r1) && (core_track_r1.index == expect_index_r1) &&
       (core_track_r1.track == expect_track_r1))))
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("track %0d read by the pass is not word %0d of the frame in its slot",
           $sampled(core_track_r1.index), $sampled(expect_index_r1));
  end

  a_vertex_read :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      vertex_known |-> core_vertex == expect_vertex)
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("vertex of the pass is not that of the frame it reads");
  end

  // header of each pass: tick, OUT_LANE_ID of cycle p and flags
  logic apb_write;
  logic [SIDEBAND_W-1:0] out_lane_id;
  logic [BAD_AGE_W-1:0] track_bad_age;
  pass_header_t expect_header;

  assign apb_write = psel && penable && pready && pwrite;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      out_lane_id   <= OUT_LANE_ID_RESET;
      track_bad_age <= BAD_AGE_NONE;
    end else begin
      if (apb_write && (paddr == ADDR_OUT_LANE_ID)) begin
        out_lane_id <= pwdata[SIDEBAND_W-1:0];
      end
      if (track_rx_end_x1.valid && !frame_good) begin
        track_bad_age <= BAD_AGE_W'(1);
      end else if (track_bad_age != BAD_AGE_NONE) begin
        track_bad_age <= track_bad_age + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass.due) begin
      expect_header <= '{
          tick: pass.tick,
          out_lane_id: out_lane_id,
          lane_error: pass.lane_error,
          calo_error: pass.error,
          track_missing: missing,
          track_error: missing && (track_bad_age <= BAD_AGE_W'(ERROR_WINDOW)),
          no_vertex: any_match && !model_vertex[select].valid
      };
    end
  end

  a_pass_header :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      expect_start_r1 |-> framer_header_r1 == expect_header)
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("pass header %h, the pass's tick, lane id and flags give %h",
           $sampled(framer_header_r1), $sampled(expect_header));
  end

  // frame hold: words 0 to 7 carry the header of their own pass, words 8 to 15 the crc
  pass_header_t header_line[HEADER_AGE+CHARGED_WORDS-2];
  logic [FLAGS_W-1:0] sent_flags;
  logic [CHARGED_WORDS-1:0][SIDEBAND_W-1:0] sent_nibbles;
  pass_header_t sent_header;
  logic [CRC_W-1:0] crc_run;
  logic [CRC_W-1:0] crc_next;
  logic [CRC_WORDS-2:0][SIDEBAND_W-1:0] crc_sent;

  always_ff @(posedge clk) begin
    header_line[0] <= framer_header_r1;
    for (int age = 1; age < HEADER_AGE + CHARGED_WORDS - 2; age++) begin
      header_line[age] <= header_line[age-1];
    end
  end

  always_comb begin
    sent_header = header_line[HEADER_AGE-2+int'(tx_index[2:0])];
    sent_flags = '0;
    sent_flags[FLAG_LANE_ERROR] = sent_header.lane_error;
    sent_flags[FLAG_CALO_ERROR] = sent_header.calo_error;
    sent_flags[FLAG_TRACK_MISSING] = sent_header.track_missing;
    sent_flags[FLAG_TRACK_ERROR] = sent_header.track_error;
    sent_flags[FLAG_NO_VERTEX] = sent_header.no_vertex;
    sent_nibbles = {sent_header.tick, sent_header.out_lane_id, sent_flags};
  end

  a_frame_header :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      tx_valid && (tx_index < POSITION_W'(CHARGED_WORDS)) |->
      tx_sideband == sent_nibbles[3'(CHARGED_WORDS-1)-tx_index[2:0]])
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("sideband of output word %0d is not the header of its pass", $sampled(tx_index));
  end

  assign crc_next = crc_of(
      (tx_index == '0) ? CRC_INIT : crc_run,
      {
        tx_data, (tx_index < POSITION_W'(SB_CRC_FIRST)) ? tx_sideband : '0
      }
  );

  always_ff @(posedge clk) begin
    if (tx_valid) begin
      crc_run <= crc_next;
      if (tx_index >= POSITION_W'(SB_CRC_FIRST)) begin
        crc_sent <= {crc_sent[CRC_WORDS-3:0], tx_sideband};
      end
    end
  end

  a_frame_crc :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      tx_valid && (tx_index == LAST_POSITION) |-> crc_next == {crc_sent, tx_sideband})
  else begin
    wv_pf_dv_pkg::error_count++;
    $error("crc in words 8 to 15 is not the crc of the output frame");
  end

endmodule

bind wv_pf_top wv_pf_formal_props_checker #(
    .TRACK_WAIT(TRACK_WAIT)
) u_formal_props_checker (
    .clk              (clk),
    .rst_sync_n       (rst_sync_n),
    .calo_rx_valid    (calo_rx_valid),
    .calo_rx_data     (calo_rx_data),
    .calo_rx_sideband (calo_rx_sideband),
    .calo_rx_end_x1   (calo_rx_end_x1),
    .track_rx_valid   (track_rx_valid),
    .track_rx_data    (track_rx_data),
    .track_rx_sideband(track_rx_sideband),
    .track_rx_end_x1  (track_rx_end_x1),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pready           (pready),
    .reader_select    (u_front.reader_slots_select_r0),
    .reader_slot      (u_front.reader_slots_slot_r0),
    .pass_events      (front_ctrl_pass_events),
    .slot_status      (front_ctrl_slot_status),
    .turn             (front_ctrl_turn),
    .core_track_r1    (front_core_track_r1),
    .core_vertex      (front_core_vertex),
    .framer_start_r1  (front_framer_start_r1),
    .framer_header_r1 (front_framer_header_r1),
    .charged_r7       (core_framer_charged_r7),
    .final_valid      (final_framer_valid),
    .final_index      (final_framer_index),
    .tx_valid         (tx_valid),
    .tx_data          (tx_data),
    .tx_sideband      (tx_sideband)
);
