module wv_pf_pass_reader
  import wv_pkg::TICK_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_bdt_pkg::frame_end_t;
  import wv_pf_pkg::*;
#(
    parameter int unsigned TRACK_WAIT = 8
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           calo_rx_end_valid_x1,
    input  frame_end_t                                     track_rx_end_x1,
    input  logic         [         TICK_W-1:0]             calo_reader_tick,
    input  logic                                           calo_reader_lane_error,
    input  logic                                           calo_reader_error,
    input  slot_status_t [NUM_TRACK_SLOTS-1:0]             slots_reader_status,
    input  logic         [NUM_TRACK_SLOTS-1:0][TICK_W-1:0] slots_reader_tick,
    input  logic                                           slots_reader_turn,
    input  track_t                                         slots_reader_track_r0,
    input  vertex_t                                        slots_reader_vertex_r0,
    input  pass_cfg_t                                      ctrl_front_cfg,
    output logic                                           reader_slots_busy_r0,
    output logic                                           reader_slots_select_r0,
    output logic                                           reader_slots_slot_r0,
    output logic         [  TRACK_INDEX_W-1:0]             reader_slots_word_r0,
    output pass_track_t                                    front_core_track_r1,
    output vertex_t                                        front_core_vertex,
    output pass_cfg_t                                      front_core_cfg,
    output logic                                           front_framer_start_r1,
    output pass_header_t                                   front_framer_header_r1,
    output pass_events_t                                   front_ctrl_pass_events
);

  // track outcomes in cycles p - 17 to p - 1 set the track input error flag
  localparam int unsigned ERROR_WINDOW = WORDS_PER_FRAME + 1;
  localparam int unsigned AGE_W = $clog2(ERROR_WINDOW + 2);
  localparam logic [AGE_W-1:0] AGE_NONE = AGE_W'(ERROR_WINDOW + 1);

  logic                         start_r0;
  logic   [NUM_TRACK_SLOTS-1:0] match_r0;
  logic                         any_match_r0;
  logic                         missing_r0;
  logic                         select_r0;
  logic                         reading_r0;
  logic                         read_slot_r0;
  logic                         read_match_r0;
  logic   [  TRACK_INDEX_W-1:0] word_r0;

  logic                         pass_slot;
  logic                         pass_match;

  logic                         track_bad_x1;
  logic   [          AGE_W-1:0] track_bad_age;

  logic                         track_valid_r1;
  logic                         track_first_r1;
  logic   [  TRACK_INDEX_W-1:0] track_index_r1;
  track_t                       track_r1;

  // pass start, W cycles after the calo outcome
  if (TRACK_WAIT == 0) begin : g_no_wait
    assign start_r0 = calo_rx_end_valid_x1;
  end else begin : g_wait
    logic                    waiting;
    logic [TRACK_WAIT_W-1:0] wait_count;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting    <= 1'b0;
        wait_count <= '0;
      end else if (calo_rx_end_valid_x1) begin
        waiting    <= 1'b1;
        wait_count <= TRACK_WAIT_W'(TRACK_WAIT - 1);
      end else if (start_r0) begin
        waiting <= 1'b0;
      end else if (waiting) begin
        wait_count <= wait_count - TRACK_WAIT_W'(1);
      end
    end

    assign start_r0 = waiting && (wait_count == '0);
  end

  // slot selection
  // The tick number of a calo frame with an input error cannot be trusted, so its pass
  // selects no slot and leaves both frames for later passes.
  always_comb begin
    for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
      match_r0[slot] = (slots_reader_status[slot].state == SLOT_COMPLETE) &&
          slots_reader_status[slot].good && !slots_reader_status[slot].used &&
          (slots_reader_tick[slot] == calo_reader_tick);
    end
  end

  assign any_match_r0 = !calo_reader_error && (|match_r0);
  assign missing_r0 = !calo_reader_error && !(|match_r0);

  // the slot that is not next in turn is the one written last
  assign select_r0 = (&match_r0) ? !slots_reader_turn : match_r0[1];

  // read of word j in cycle p + j
  // Passes are at least 16 cycles apart, so the word count is zero between passes and a
  // pass is running exactly while it is not.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_r0 <= '0;
    end else if (reading_r0) begin
      word_r0 <= word_r0 + TRACK_INDEX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_slot  <= 1'b0;
      pass_match <= 1'b0;
    end else if (start_r0) begin
      pass_slot  <= select_r0;
      pass_match <= any_match_r0;
    end
  end

  assign reading_r0 = start_r0 || (word_r0 != '0);
  assign read_slot_r0 = start_r0 ? select_r0 : pass_slot;
  assign read_match_r0 = start_r0 ? any_match_r0 : pass_match;

  assign reader_slots_busy_r0 = reading_r0 && read_match_r0;
  assign reader_slots_select_r0 = start_r0 && any_match_r0;
  assign reader_slots_slot_r0 = read_slot_r0;
  assign reader_slots_word_r0 = word_r0;

  // tracks to the pass core
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_r1 <= 1'b0;
      track_first_r1 <= 1'b0;
    end else begin
      track_valid_r1 <= reading_r0;
      track_first_r1 <= start_r0;
    end
  end

  always_ff @(posedge clk) begin
    if (reading_r0) begin
      track_index_r1 <= word_r0;
      track_r1       <= read_match_r0 ? slots_reader_track_r0 : '0;
    end
  end

  assign front_core_track_r1 = '{
          valid: track_valid_r1,
          first: track_first_r1,
          index: track_index_r1,
          track: track_r1
      };

  // vertex and settings, held until the next pass start
  always_ff @(posedge clk) begin
    if (start_r0) begin
      front_core_vertex <= any_match_r0 ? slots_reader_vertex_r0 : '0;
      front_core_cfg    <= ctrl_front_cfg;
    end
  end

  // track input error window
  assign track_bad_x1 = track_rx_end_x1.valid && (track_rx_end_x1.crc_error ||
      track_rx_end_x1.framing_error || track_rx_end_x1.lane_id_error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_bad_age <= AGE_NONE;
    end else if (track_bad_x1) begin
      track_bad_age <= AGE_W'(1);
    end else if (track_bad_age != AGE_NONE) begin
      track_bad_age <= track_bad_age + AGE_W'(1);
    end
  end

  // header to the framer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_framer_start_r1 <= 1'b0;
    end else begin
      front_framer_start_r1 <= start_r0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_r0) begin
      front_framer_header_r1 <= '{
          tick: calo_reader_tick,
          out_lane_id: ctrl_front_cfg.out_lane_id,
          lane_error: calo_reader_lane_error,
          calo_error: calo_reader_error,
          track_missing: missing_r0,
          track_error: missing_r0 && (track_bad_age <= AGE_W'(ERROR_WINDOW)),
          no_vertex: any_match_r0 && !slots_reader_vertex_r0.valid
      };
    end
  end

  assign front_ctrl_pass_events = '{
          missing: start_r0 && missing_r0,
          no_vertex: start_r0 && any_match_r0 && !slots_reader_vertex_r0.valid
      };

endmodule
