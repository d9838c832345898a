module wv_pf_framer
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::PAYLOAD_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pkg::CRC_W;
  import wv_pkg::CRC_INIT;
  import wv_pkg::FLAGS_W;
  import wv_pkg::SB_CRC_FIRST;
  import wv_pf_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              front_framer_start_r1,
    input  pass_header_t                      front_framer_header_r1,
    input  charged_out_t                      core_framer_charged_r7,
    input  logic                              final_framer_valid,
    input  logic         [OBJECT_INDEX_W-1:0] final_framer_index,
    input  candidate_t                        final_framer_candidate,
    output logic                              framer_ctrl_frame_out,
    output logic                              tx_valid,
    output logic         [        DATA_W-1:0] tx_data,
    output logic         [    SIDEBAND_W-1:0] tx_sideband
);

  // Every word runs down one hold line. The register at depth d holds, in cycle t, the word
  // that is on the pins in cycle t + d, so each word is written at the depth that its
  // send cycle gives and no two words ever meet.
  localparam int unsigned LOAD_CYCLE = STAGE_CHARGED_OUT + NUM_TRACKS;
  localparam int unsigned NEUTRAL_CYCLE = HANDOFF_CYCLE + 6;
  localparam int unsigned CHARGED_DEPTH = TX_CYCLE - LOAD_CYCLE - 1;
  localparam int unsigned TOP_DEPTH = TX_CYCLE + NEUTRAL_FIRST_WORD - (NEUTRAL_CYCLE + 1) - 1;
  localparam int unsigned NEUTRAL_LAST_DEPTH = TOP_DEPTH - (NUM_OBJECTS / CANDS_PER_WORD - 1);
  localparam int unsigned CRC_WORDS = WORDS_PER_FRAME - SB_CRC_FIRST;
  localparam int unsigned CRC_DEPTH = CRC_WORDS;
  localparam int unsigned POSITION_W = $clog2(WORDS_PER_FRAME);
  localparam int unsigned WORD_INDEX_W = $clog2(CHARGED_WORDS);
  localparam int unsigned NEUTRAL_INDEX_W = OBJECT_INDEX_W - 1;
  localparam int unsigned DEPTH_W = $clog2(TOP_DEPTH + 1);
  localparam int unsigned HEADER_NIBBLES = CHARGED_WORDS;
  localparam logic [TRACK_INDEX_W-1:0] LAST_TRACK = TRACK_INDEX_W'(NUM_TRACKS - 1);
  localparam logic [WORD_INDEX_W-1:0] LAST_CHARGED_WORD = WORD_INDEX_W'(CHARGED_WORDS - 1);
  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(WORDS_PER_FRAME - 1);
  localparam logic [POSITION_W-1:0] CRC_FIRST_POSITION = POSITION_W'(SB_CRC_FIRST);

  if ((CHARGED_DEPTH < CRC_DEPTH) || (NEUTRAL_LAST_DEPTH < CRC_DEPTH)) begin : g_crc_check
    $error("a word reaches the crc depth before it is written");
  end

  if (CHARGED_DEPTH > TOP_DEPTH) begin : g_depth_check
    $error("charged words are written above the top of the hold");
  end

  logic         [                1:0]                 header_pending;
  logic                                               header_write_select;
  logic                                               header_read_select;
  pass_header_t [                1:0]                 header_store;
  pass_header_t                                       header_r23;
  logic         [        FLAGS_W-1:0]                 flags_r23;
  logic         [ HEADER_NIBBLES-1:0][SIDEBAND_W-1:0] header_nibbles_r23;

  candidate_t   [     NUM_TRACKS-1:0]                 charged_store;
  logic                                               load_start_r22;
  logic                                               load_active_r23;
  logic         [   WORD_INDEX_W-1:0]                 load_word_r23;
  logic         [      PAYLOAD_W-1:0]                 charged_payload_r23;
  logic         [     SIDEBAND_W-1:0]                 charged_nibble_r23;

  candidate_t                                         even_candidate;
  logic                                               neutral_load;
  logic         [NEUTRAL_INDEX_W-1:0]                 neutral_word;
  logic         [        DEPTH_W-1:0]                 neutral_depth;

  logic         [        TOP_DEPTH:0]                 hold_valid;
  logic         [        TOP_DEPTH:0][ PAYLOAD_W-1:0] hold_payload;
  logic         [    CHARGED_DEPTH:0][SIDEBAND_W-1:0] hold_sideband;
  logic         [        TOP_DEPTH:0]                 valid_next;
  logic         [        TOP_DEPTH:0][ PAYLOAD_W-1:0] payload_next;
  logic         [    CHARGED_DEPTH:0][SIDEBAND_W-1:0] sideband_next;

  logic         [     POSITION_W-1:0]                 crc_position;
  logic         [     SIDEBAND_W-1:0]                 crc_nibble;
  logic         [          CRC_W-1:0]                 crc_run;
  logic         [          CRC_W-1:0]                 crc_base;
  logic         [          CRC_W-1:0]                 crc_next;
  logic                                               crc_done;

  logic         [     POSITION_W-1:0]                 tx_position;

  // header of each frame until its charged words are written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_pending      <= '0;
      header_write_select <= 1'b0;
      header_read_select  <= 1'b0;
    end else begin
      if (load_active_r23 && (load_word_r23 == LAST_CHARGED_WORD)) begin
        header_pending[header_read_select] <= 1'b0;
        header_read_select <= !header_read_select;
      end
      if (front_framer_start_r1) begin
        header_pending[header_write_select] <= 1'b1;
        header_write_select <= !header_write_select;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (front_framer_start_r1) begin
      header_store[header_write_select] <= front_framer_header_r1;
    end
  end

  assign header_r23 = header_store[header_read_select];

  always_comb begin
    flags_r23 = '0;
    flags_r23[FLAG_LANE_ERROR] = header_r23.lane_error;
    flags_r23[FLAG_CALO_ERROR] = header_r23.calo_error;
    flags_r23[FLAG_TRACK_MISSING] = header_r23.track_missing;
    flags_r23[FLAG_TRACK_ERROR] = header_r23.track_error;
    flags_r23[FLAG_NO_VERTEX] = header_r23.no_vertex;
  end

  assign header_nibbles_r23 = {header_r23.tick, header_r23.out_lane_id, flags_r23};

  // charged candidates by track
  // The next pass writes track j in p + 23 + j at the earliest, in or after the cycle in
  // which this pass reads it.
  always_ff @(posedge clk) begin
    if (core_framer_charged_r7.valid) begin
      charged_store[core_framer_charged_r7.index] <= core_framer_charged_r7.candidate;
    end
  end

  // charged words, one a cycle from p + 23
  assign load_start_r22 = core_framer_charged_r7.valid &&
      (core_framer_charged_r7.index == LAST_TRACK) && header_pending[header_read_select];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_active_r23 <= 1'b0;
      load_word_r23   <= '0;
    end else if (load_start_r22) begin
      load_active_r23 <= 1'b1;
      load_word_r23   <= '0;
    end else if (load_active_r23) begin
      load_active_r23 <= load_word_r23 != LAST_CHARGED_WORD;
      load_word_r23   <= load_word_r23 + WORD_INDEX_W'(1);
    end
  end

  assign charged_payload_r23 = {
    charged_store[{load_word_r23, 1'b1}], charged_store[{load_word_r23, 1'b0}]
  };
  assign charged_nibble_r23 = header_nibbles_r23[LAST_CHARGED_WORD-load_word_r23];

  // neutral words, each when its odd candidate arrives
  always_ff @(posedge clk) begin
    if (final_framer_valid && !final_framer_index[0]) begin
      even_candidate <= final_framer_candidate;
    end
  end

  assign neutral_load  = final_framer_valid && final_framer_index[0];
  assign neutral_word  = final_framer_index[OBJECT_INDEX_W-1:1];
  assign neutral_depth = DEPTH_W'(TOP_DEPTH) - DEPTH_W'(neutral_word);

  // hold line
  // Only the first neutral word is written at the top, so the top takes it in every cycle.
  // The sideband of a neutral word is undefined until the crc is written into it.
  always_comb begin
    valid_next = {1'b0, hold_valid[TOP_DEPTH:1]};
    payload_next[TOP_DEPTH] = {final_framer_candidate, even_candidate};
    payload_next[TOP_DEPTH-1:0] = hold_payload[TOP_DEPTH:1];
    sideband_next[CHARGED_DEPTH] = charged_nibble_r23;
    sideband_next[CHARGED_DEPTH-1:0] = hold_sideband[CHARGED_DEPTH:1];

    if (load_active_r23) begin
      valid_next[CHARGED_DEPTH]   = 1'b1;
      payload_next[CHARGED_DEPTH] = charged_payload_r23;
    end

    if (neutral_load) begin
      valid_next[neutral_depth]   = 1'b1;
      payload_next[neutral_depth] = {final_framer_candidate, even_candidate};
    end

    // words 8 to 15 are in depths 1 to 8 when word 15 is in the crc
    if (crc_done) begin
      for (int word = 0; word < CRC_WORDS; word++) begin
        sideband_next[CRC_DEPTH-CRC_WORDS+word] = crc_next[CRC_W-1-SIDEBAND_W*word-:SIDEBAND_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= '0;
    end else begin
      hold_valid <= valid_next;
    end
  end

  always_ff @(posedge clk) begin
    hold_payload  <= payload_next;
    hold_sideband <= sideband_next;
  end

  // output crc, one word a cycle from p + 29
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_position <= '0;
    end else begin
      crc_position <= hold_valid[CRC_DEPTH] ? crc_position + POSITION_W'(1) : '0;
    end
  end

  assign crc_nibble = (crc_position < CRC_FIRST_POSITION) ? hold_sideband[CRC_DEPTH] : '0;
  assign crc_base = (crc_position == '0) ? CRC_INIT : crc_run;
  assign crc_next = wv_crc_pkg::crc32_step(
      crc_base, {crc_position, hold_payload[CRC_DEPTH], crc_nibble}
  );
  assign crc_done = hold_valid[CRC_DEPTH] && (crc_position == LAST_POSITION);

  always_ff @(posedge clk) begin
    if (hold_valid[CRC_DEPTH]) begin
      crc_run <= crc_next;
    end
  end

  // output word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_position <= '0;
    end else begin
      tx_position <= hold_valid[0] ? tx_position + POSITION_W'(1) : '0;
    end
  end

  assign tx_valid = hold_valid[0];
  assign tx_data = {tx_position, hold_payload[0]};
  assign tx_sideband = hold_sideband[0];
  assign framer_ctrl_frame_out = hold_valid[0] && (tx_position == '0);

endmodule
