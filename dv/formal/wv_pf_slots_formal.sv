module wv_pf_slots_formal
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::PAYLOAD_W;
  import wv_pkg::TICK_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pkg::SB_TICK_FIRST;
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_bdt_pkg::POSITION_W;
  import wv_bdt_pkg::slot_t;
  import wv_bdt_pkg::frame_end_t;
  import wv_pf_pkg::*;
#(
    parameter int unsigned TRACK_WAIT = 8
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         rst_sync_n,
    input logic                                                         calo_rx_valid,
    input logic         [                   DATA_W-1:0]                 calo_rx_data,
    input logic         [               SIDEBAND_W-1:0]                 calo_rx_sideband,
    input logic                                                         calo_rx_running,
    input logic         [               POSITION_W-1:0]                 calo_rx_expect,
    input logic         [               POSITION_W-1:0]                 calo_rx_start_max_index,
    input slot_t                                                        calo_rx_slot_x1,
    input frame_end_t                                                   calo_rx_end_x1,
    input logic                                                         track_rx_valid,
    input logic         [                   DATA_W-1:0]                 track_rx_data,
    input logic         [               SIDEBAND_W-1:0]                 track_rx_sideband,
    input logic                                                         track_rx_running,
    input logic         [               POSITION_W-1:0]                 track_rx_expect,
    input logic         [               POSITION_W-1:0]                 track_rx_start_max_index,
    input slot_t                                                        track_rx_slot_x1,
    input frame_end_t                                                   track_rx_end_x1,
    input logic                                                         reader_select,
    input logic                                                         reader_slot,
    input pass_events_t                                                 pass_events,
    input slot_status_t [          NUM_TRACK_SLOTS-1:0]                 slot_status,
    input logic                                                         turn,
    input track_t       [          NUM_TRACK_SLOTS-1:0][NUM_TRACKS-1:0] track_hold,
    input vertex_t      [          NUM_TRACK_SLOTS-1:0]                 vertex_hold,
    input logic         [          NUM_TRACK_SLOTS-1:0][    TICK_W-1:0] tick_hold,
    input logic                                                         psel,
    input logic                                                         penable,
    input logic                                                         pwrite,
    input logic         [               APB_ADDR_W-1:0]                 paddr,
    input logic         [               APB_DATA_W-1:0]                 pwdata,
    input logic                                                         pready,
    input logic         [               SIDEBAND_W-1:0]                 cfg_out_lane_id,
    input logic         [$clog2(WORDS_PER_FRAME+3)-1:0]                 reader_bad_age,
    input logic                                                         framer_start_r1,
    input pass_header_t                                                 framer_header_r1,
    input pass_track_t                                                  core_track_r1,
    input vertex_t                                                      core_vertex
);

  localparam int unsigned TICK_NIBBLES = TICK_W / SIDEBAND_W;
  localparam int unsigned FLAGS_LAST = wv_pkg::SB_FLAGS_FIRST + wv_pkg::FLAGS_W / SIDEBAND_W - 1;
  localparam logic [POSITION_W-1:0] UPSTREAM_POSITION =
      POSITION_W'(FLAGS_LAST - IN_FLAG_UPSTREAM_ERROR / SIDEBAND_W);
  localparam int unsigned UPSTREAM_BIT = IN_FLAG_UPSTREAM_ERROR % SIDEBAND_W;
  localparam logic [POSITION_W-1:0] LANE_ERROR_POSITION =
      POSITION_W'(FLAGS_LAST - IN_FLAG_LANE_ERROR / SIDEBAND_W);
  localparam int unsigned LANE_ERROR_BIT = IN_FLAG_LANE_ERROR % SIDEBAND_W;
  localparam int unsigned ERROR_WINDOW = WORDS_PER_FRAME + 1;
  localparam int unsigned BAD_AGE_W = $clog2(ERROR_WINDOW + 2);
  localparam logic [BAD_AGE_W-1:0] BAD_AGE_NONE = BAD_AGE_W'(ERROR_WINDOW + 1);
  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(WORDS_PER_FRAME - 1);
  localparam logic [TRACK_INDEX_W-1:0] LAST_TRACK = TRACK_INDEX_W'(NUM_TRACKS - 1);

  typedef struct packed {
    logic              due;
    logic [TICK_W-1:0] tick;
    logic              lane_error;
    logic              error;
  } pass_due_t;

  logic                                           started = 1'b0;

  logic                                           calo_slot;
  logic                                           calo_first;
  logic         [     POSITION_W-1:0]             calo_position;
  logic                                           calo_taken;
  logic                                           calo_last;
  logic         [       POSITION_W:0]             calo_since_last;
  logic                                           calo_slot_x1;
  logic                                           calo_first_x1;
  logic         [     POSITION_W-1:0]             calo_position_x1;
  logic         [     SIDEBAND_W-1:0]             calo_sideband_x1;
  logic         [         TICK_W-1:0]             calo_tick;
  logic         [         TICK_W-1:0]             calo_tick_next;
  logic                                           calo_upstream;
  logic                                           calo_upstream_next;
  logic                                           calo_lane_error;
  logic                                           calo_lane_error_next;
  logic         [     SIDEBAND_W-1:0]             out_lane_id;
  logic         [      BAD_AGE_W-1:0]             track_bad_age;
  pass_header_t                                   expect_header;

  logic                                           track_slot;
  logic                                           track_first;
  logic         [     POSITION_W-1:0]             track_position;
  logic                                           track_taken;
  logic                                           track_last;
  logic         [       POSITION_W:0]             track_since_last;
  logic                                           track_slot_x1;
  logic                                           track_first_x1;
  logic                                           track_taken_x1;
  logic         [     POSITION_W-1:0]             track_position_x1;
  logic         [      PAYLOAD_W-1:0]             track_payload_x1;
  logic         [     SIDEBAND_W-1:0]             track_sideband_x1;
  logic                                           track_broken;
  logic                                           track_broken_next;

  pass_due_t                                      due_now;
  pass_due_t                                      pass;

  slot_state_e  [NUM_TRACK_SLOTS-1:0]             model_state;
  logic         [NUM_TRACK_SLOTS-1:0]             model_good;
  logic         [NUM_TRACK_SLOTS-1:0]             model_used;
  logic                                           model_turn;
  logic                                           watch_slot;
  logic         [  TRACK_INDEX_W-1:0]             watch_word;
  track_t                                         model_track;
  vertex_t      [NUM_TRACK_SLOTS-1:0]             model_vertex;
  logic         [NUM_TRACK_SLOTS-1:0][TICK_W-1:0] model_tick;

  logic         [NUM_TRACK_SLOTS-1:0]             match;
  logic                                           any_match;
  logic                                           missing;
  logic                                           select;

  logic                                           read_active;
  logic         [  TRACK_INDEX_W-1:0]             read_count;
  logic                                           read_held_slot;
  logic                                           read_held_match;
  logic                                           reading;
  logic         [  TRACK_INDEX_W-1:0]             read_word;
  logic                                           read_slot;
  logic                                           read_match;
  logic                                           busy;

  logic                                           frame_start;
  logic                                           frame_drop;
  logic                                           frame_open;
  logic                                           frame_written;
  logic                                           frame_slot;
  logic                                           write;
  logic                                           write_slot;
  logic                                           frame_good;
  logic                                           close;

  logic                                           expect_valid_r1;
  logic                                           expect_first_r1;
  logic         [  TRACK_INDEX_W-1:0]             expect_index_r1;
  logic                                           expect_watched_r1;
  track_t                                         expect_track_r1;
  logic                                           expect_start_r1;
  logic                                           vertex_known;
  vertex_t                                        expect_vertex;

  logic                                           setup_seen;
  logic                                           waiting;
  logic         [     APB_ADDR_W-1:0]             held_addr;
  logic         [     APB_DATA_W-1:0]             held_data;
  logic                                           held_write;

  logic                                           dropped_seen;
  logic                                           behind_seen;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Reset at the start, and at any time after. Slot contents are not reset, so the model's
  // copy starts from the same values.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (model_track == track_hold[watch_slot][watch_word]);
      assume (model_vertex == vertex_hold);
      assume (model_tick == tick_hold);
    end
  end

  // apb requester rules
  always_ff @(posedge clk) begin
    setup_seen <= started && psel && !penable;
    waiting    <= started && psel && penable && !pready;
    held_addr  <= paddr;
    held_data  <= pwdata;
    held_write <= pwrite;
  end

  always_comb begin
    if (started) begin
      assume (!penable || psel);
      if (setup_seen || waiting) begin
        assume (psel && penable);
        assume ((paddr == held_addr) && (pwdata == held_data) && (pwrite == held_write));
      end else begin
        assume (!penable);
      end
    end
  end

  // frames on both lanes
  wv_pf_lane_formal u_calo_lane (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .rx_valid          (calo_rx_valid),
      .rx_index          (calo_rx_data[DATA_W-1-:POSITION_W]),
      .rx_running        (calo_rx_running),
      .rx_expect         (calo_rx_expect),
      .rx_start_max_index(calo_rx_start_max_index),
      .rx_slot_x1        (calo_rx_slot_x1),
      .slot              (calo_slot),
      .slot_first        (calo_first),
      .slot_position     (calo_position),
      .slot_taken        (calo_taken),
      .slot_last         (calo_last),
      .since_last_slot   (calo_since_last)
  );

  wv_pf_lane_formal u_track_lane (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .rx_valid          (track_rx_valid),
      .rx_index          (track_rx_data[DATA_W-1-:POSITION_W]),
      .rx_running        (track_rx_running),
      .rx_expect         (track_rx_expect),
      .rx_start_max_index(track_rx_start_max_index),
      .rx_slot_x1        (track_rx_slot_x1),
      .slot              (track_slot),
      .slot_first        (track_first),
      .slot_position     (track_position),
      .slot_taken        (track_taken),
      .slot_last         (track_last),
      .since_last_slot   (track_since_last)
  );

  // words as taken, one cycle after the pins, zero where not taken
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

  // calo tick and upstream flag, words a back-dated start skipped as zero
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
      calo_upstream_next = calo_sideband_x1[UPSTREAM_BIT];
    end
    if (calo_position_x1 == LANE_ERROR_POSITION) begin
      calo_lane_error_next = calo_sideband_x1[LANE_ERROR_BIT];
    end
  end

  always_ff @(posedge clk) begin
    if (calo_slot_x1) begin
      calo_tick       <= calo_tick_next;
      calo_upstream   <= calo_upstream_next;
      calo_lane_error <= calo_lane_error_next;
    end
  end

  // pass of each calo frame, W cycles after its outcome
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
    pass_due_t [TRACK_WAIT-1:0] due_line;

    always_ff @(posedge clk or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        due_line <= '0;
      end else begin
        due_line[0] <= due_now;
        for (int stage = 1; stage < TRACK_WAIT; stage++) begin
          due_line[stage] <= due_line[stage-1];
        end
      end
    end

    assign pass = due_line[TRACK_WAIT-1];
  end

  // selection at the pass start
  always_comb begin
    for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
      match[slot] = (model_state[slot] == SLOT_COMPLETE) && model_good[slot] &&
          !model_used[slot] && (model_tick[slot] == pass.tick);
    end
  end

  assign any_match = pass.due && !pass.error && (|match);
  assign missing = pass.due && !pass.error && !(|match);
  assign select = (&match) ? !model_turn : match[1];

  // a pass reads word j in p + j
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

  // Track frames go to the slot not written last. A frame whose start is back-dated behind
  // the read of its slot (s < p - 1, that is read word < start position at f + 1) is dropped.
  assign frame_start = track_slot_x1 && track_first_x1;
  assign frame_drop = frame_start && busy && (read_slot == model_turn) &&
      (read_word < track_position_x1);
  assign frame_open = frame_start && !frame_drop;
  assign write = track_slot_x1 && (frame_start ? frame_open : frame_written);
  assign write_slot = frame_start ? model_turn : frame_slot;

  always_comb begin
    track_broken_next = frame_start ? (track_position_x1 != '0) : (track_broken || !track_taken_x1);
  end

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
    end else begin
      if (frame_start) begin
        frame_written <= frame_open;
        frame_slot    <= model_turn;
      end
      if (frame_open) begin
        model_turn <= !model_turn;
      end
    end
  end

  // slot states
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      model_state <= {NUM_TRACK_SLOTS{SLOT_EMPTY}};
      model_good  <= '0;
      model_used  <= '0;
    end else begin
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

  // One word of one slot, chosen freely and fixed for the whole run, stands for every word.
  always_ff @(posedge clk) begin
    watch_slot <= watch_slot;
    watch_word <= watch_word;
  end

  // slot contents, word k of a frame at the end of s + k + 1
  always_ff @(posedge clk) begin
    if (write && (write_slot == watch_slot) && (track_position_x1 == watch_word)) begin
      model_track <= track_payload_x1[TRACK_W-1:0];
    end
    for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
      if (write && (write_slot == 1'(slot))) begin
        if (track_position_x1 == '0) begin
          model_vertex[slot] <= '{
              z: track_payload_x1[VERTEX_Z_LSB+:Z_W],
              valid: track_payload_x1[VERTEX_VALID_BIT]
          };
        end
        for (int nibble = 0; nibble < TICK_NIBBLES; nibble++) begin
          if (track_position_x1 == POSITION_W'(SB_TICK_FIRST + nibble)) begin
            model_tick[slot][TICK_W-1-SIDEBAND_W*nibble-:SIDEBAND_W] <= track_sideband_x1;
          end
        end
      end
    end
  end

  // OUT_LANE_ID as written over APB, in effect from the cycle after the access cycle
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      out_lane_id <= OUT_LANE_ID_RESET;
    end else if (psel && penable && pready && pwrite && (paddr == ADDR_OUT_LANE_ID)) begin
      out_lane_id <= pwdata[SIDEBAND_W-1:0];
    end
  end

  // track outcomes that are not good, with their slot of word 15 up to 17 cycles back
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      track_bad_age <= BAD_AGE_NONE;
    end else if (track_rx_end_x1.valid && !frame_good) begin
      track_bad_age <= BAD_AGE_W'(1);
    end else if (track_bad_age != BAD_AGE_NONE) begin
      track_bad_age <= track_bad_age + 1'b1;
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

  // what the reader must hand to the pass core one cycle later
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
    expect_index_r1   <= read_word;
    expect_watched_r1 <= !read_match || ((read_slot == watch_slot) && (read_word == watch_word));
    expect_track_r1   <= read_match ? model_track : '0;
    if (pass.due) begin
      expect_vertex <= any_match ? model_vertex[select] : '0;
    end
  end

  always_comb begin
    if (rst_sync_n) begin
      // the receivers' outcomes come in the slot of word 15
      assert (calo_rx_end_x1.valid == (calo_slot_x1 && (calo_position_x1 == LAST_POSITION)));
      assert (track_rx_end_x1.valid == (track_slot_x1 && (track_position_x1 == LAST_POSITION)));
      assert (!track_rx_end_x1.valid || (track_rx_end_x1.framing_error == track_broken_next));

      // passes start W + 1 cycles after the calo word-15 slot and never overlap
      assert (!(pass.due && read_active));
      assert (framer_start_r1 == expect_start_r1);

      // the pass reads a complete, good, unread slot with the calo frame's tick number
      assert (reader_select == any_match);
      if (reader_select) begin
        assert (reader_slot == select);
        assert (model_state[reader_slot] == SLOT_COMPLETE);
        assert (model_good[reader_slot]);
        assert (!model_used[reader_slot]);
        assert (model_tick[reader_slot] == pass.tick);
      end
      assert (pass_events.missing == missing);

      // no write lands in the slot under read before the read of the same word
      assert (!(write && busy && (write_slot == read_slot) && (track_position_x1 > read_word)));

      // a slot is being written exactly while the frame written to it runs
      for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
        assert ((model_state[slot] == SLOT_WRITING) == (track_slot_x1 && !track_first_x1 &&
                                                        frame_written && (frame_slot == 1'(slot))));
      end
      if (track_slot_x1 && !track_first_x1 && frame_written) begin
        assert (frame_slot != model_turn);
      end

      // slot states as STATUS shows them
      assert (turn == model_turn);
      for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
        assert (slot_status[slot].state == model_state[slot]);
        assert (slot_status[slot].good == model_good[slot]);
        assert (slot_status[slot].used == model_used[slot]);
      end

      // word j read in p + j, one cycle later on the reader's output
      assert (core_track_r1.valid == expect_valid_r1);
      if (expect_valid_r1) begin
        assert (core_track_r1.first == expect_first_r1);
        assert (core_track_r1.index == expect_index_r1);
        if (expect_watched_r1) begin
          assert (core_track_r1.track == expect_track_r1);
        end
      end
      if (vertex_known) begin
        assert (core_vertex == expect_vertex);
      end

      // the header of the pass, with the settings of cycle p
      assert (cfg_out_lane_id == out_lane_id);
      assert (reader_bad_age == track_bad_age);
      if (expect_start_r1) begin
        assert (framer_header_r1 == expect_header);
      end
    end

    // every word that the receiver takes lands in its slot
    assert (track_hold[watch_slot][watch_word] == model_track);
    assert (vertex_hold == model_vertex);
    assert (tick_hold == model_tick);
  end

  // reachability: a dropped frame, and a frame written behind the pass at the early edge
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      dropped_seen <= 1'b0;
      behind_seen  <= 1'b0;
    end else begin
      dropped_seen <= dropped_seen || frame_drop;
      behind_seen  <= behind_seen || (frame_open && busy && (read_slot == model_turn) &&
                                      (read_word == '0) && (track_position_x1 == '0));
    end
  end

  always_comb begin
    if (rst_sync_n) begin
      cover (reader_select && (&match));
      cover (dropped_seen && reader_select);
      cover (behind_seen && expect_valid_r1 && (expect_index_r1 == LAST_TRACK) &&
             expect_track_r1.valid);
    end
  end

endmodule

bind wv_pf_top wv_pf_slots_formal #(
    .TRACK_WAIT(TRACK_WAIT)
) u_slots_formal (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .rst_sync_n              (rst_sync_n),
    .calo_rx_valid           (calo_rx_valid),
    .calo_rx_data            (calo_rx_data),
    .calo_rx_sideband        (calo_rx_sideband),
    .calo_rx_running         (u_calo_rx.running_x0),
    .calo_rx_expect          (u_calo_rx.expect_x0),
    .calo_rx_start_max_index (u_calo_rx.start_max_index_x0),
    .calo_rx_slot_x1         (calo_rx_slot_x1),
    .calo_rx_end_x1          (calo_rx_end_x1),
    .track_rx_valid          (track_rx_valid),
    .track_rx_data           (track_rx_data),
    .track_rx_sideband       (track_rx_sideband),
    .track_rx_running        (u_track_rx.running_x0),
    .track_rx_expect         (u_track_rx.expect_x0),
    .track_rx_start_max_index(u_track_rx.start_max_index_x0),
    .track_rx_slot_x1        (track_rx_slot_x1),
    .track_rx_end_x1         (track_rx_end_x1),
    .reader_select           (u_front.reader_slots_select_r0),
    .reader_slot             (u_front.reader_slots_slot_r0),
    .pass_events             (front_ctrl_pass_events),
    .slot_status             (front_ctrl_slot_status),
    .turn                    (front_ctrl_turn),
    .track_hold              (u_front.u_track_slots.track_hold),
    .vertex_hold             (u_front.u_track_slots.vertex_hold),
    .tick_hold               (u_front.u_track_slots.tick_hold),
    .psel                    (psel),
    .penable                 (penable),
    .pwrite                  (pwrite),
    .paddr                   (paddr),
    .pwdata                  (pwdata),
    .pready                  (pready),
    .cfg_out_lane_id         (ctrl_front_cfg.out_lane_id),
    .reader_bad_age          (u_front.u_pass_reader.track_bad_age),
    .framer_start_r1         (front_framer_start_r1),
    .framer_header_r1        (front_framer_header_r1),
    .core_track_r1           (front_core_track_r1),
    .core_vertex             (front_core_vertex)
);
