module wv_bdt_framer
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::PAYLOAD_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pkg::CRC_W;
  import wv_pkg::CRC_INIT;
  import wv_pkg::FLAGS_W;
  import wv_pkg::SB_CRC_FIRST;
  import wv_bdt_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  slot_t                       rx_slot_x1,
    input  frame_end_t                  rx_framer_end_x1,
    input  epoch_t                      store_epoch,
    input  logic                        store_configured,
    input  tag_t                        score_framer_tag_res,
    input  result_t                     score_framer_result_res,
    input  logic       [SIDEBAND_W-1:0] ctrl_framer_tx_lane_id,
    output logic                        framer_ctrl_frame_out,
    output logic                        framer_ctrl_passes_valid,
    output logic       [PASS_INC_W-1:0] framer_ctrl_jet_passes,
    output logic       [PASS_INC_W-1:0] framer_ctrl_eg_passes,
    output logic                        tx_valid,
    output logic       [    DATA_W-1:0] tx_data,
    output logic       [SIDEBAND_W-1:0] tx_sideband
);

  // word 0 enters the crc in the cycle after the frame's end is known
  localparam int unsigned STAGE_CRC = STAGE_RX + WORDS_PER_FRAME;
  localparam int unsigned STAGE_TX = WORDS_PER_FRAME - 1 + LATENCY;
  localparam int unsigned RAW_DEPTH = STAGE_CRC - STAGE_RX;
  localparam int unsigned SENT_DEPTH = STAGE_TX - STAGE_CRC - 1;
  localparam int unsigned CRC_WORDS = WORDS_PER_FRAME - SB_CRC_FIRST;

  // payload bits held for every word, and those held for words 0 to 3 alone
  localparam int unsigned LINE_W = EG_RESULT_LSB;
  localparam int unsigned TOP_W = PAYLOAD_W - LINE_W;
  localparam int unsigned HEAD_WORDS = RESULT_SUMMARY_FIRST;
  localparam int unsigned HEAD_INDEX_W = $clog2(HEAD_WORDS);
  localparam int unsigned FLAGS_HIGH_W = FLAGS_FORWARD_W - SIDEBAND_W;

  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(WORDS_PER_FRAME - 1);
  localparam logic [POSITION_W-1:0] SUMMARY_FIRST = POSITION_W'(RESULT_SUMMARY_FIRST);
  localparam logic [POSITION_W-1:0] FLAGS_LAST = POSITION_W'(SB_CRC_FIRST - 1);
  localparam logic [POSITION_W-1:0] FLAGS_HIGH_POSITION = FLAGS_LAST - POSITION_W'(1);
  localparam logic [POSITION_W-1:0] EG_POSITION = POSITION_W'(EG_FIRST);
  localparam logic [POSITION_W-1:0] EPOCH_MOVE_POSITION = POSITION_W'(1);
  localparam int unsigned JETS_PER_WORD = 2;
  localparam int unsigned PAIR_W = $clog2(JETS_PER_FRAME / JETS_PER_WORD);
  localparam int unsigned CANDIDATE_W = $clog2(JETS_PER_FRAME);
  localparam int unsigned EG_OWN = JETS_PER_FRAME / 2;
  localparam int unsigned JET_PASS_LOW = SUMMARY_LSB + RESULT_W - 1;
  localparam int unsigned JET_PASS_HIGH = SUMMARY_LSB + 2 * RESULT_W - 1;
  localparam int unsigned EG_PASS = EG_RESULT_LSB + RESULT_W - 1;
  localparam int unsigned FLAG_NIBBLES = FLAGS_W / SIDEBAND_W;
  localparam int unsigned HEADER_NIBBLES = FLAG_NIBBLES + 1;
  localparam int unsigned HEADER_NIBBLE_W = $clog2(HEADER_NIBBLES);

  if (SENT_DEPTH < CRC_WORDS) begin : g_crc_check
    $error("word %0d leaves before the crc is complete", SB_CRC_FIRST);
  end

  typedef struct packed {
    logic [PAYLOAD_W-1:0]  payload;
    logic [SIDEBAND_W-1:0] sideband;
  } held_word_t;

  typedef struct packed {
    logic [SUMMARY_W-EPOCH_LSB-$bits(epoch_t)-1:0] zero;
    epoch_t                                        epoch;
    result_t                                       odd;
    result_t                                       even;
  } summary_t;

  logic                                             first_x2;
  logic       [     POSITION_W-1:0]                 first_position_x2;
  epoch_t                                           pending_epoch_x2;
  logic                                             pending_configured_x2;

  logic       [      RAW_DEPTH-1:0][    LINE_W-1:0] raw_hold;
  logic       [     HEAD_WORDS-1:0][     TOP_W-1:0] head_top_x17;
  logic       [     HEAD_WORDS-1:0][SIDEBAND_W-1:0] head_tick_x17;
  logic       [FLAGS_FORWARD_W-1:0]                 flags_forward_x17;

  logic                                             active_x17;
  logic       [     POSITION_W-1:0]                 position_x17;
  logic       [     POSITION_W-1:0]                 missing_x17;
  logic                                             error_x17;
  epoch_t                                           epoch_x17;
  logic                                             configured_x17;
  logic       [     SIDEBAND_W-1:0]                 lane_id_x17;
  result_t    [ JETS_PER_FRAME-1:0]                 jet_result_x17;
  result_t    [         EG_OWN-1:0]                 eg_result_x17;

  logic                                             taken_x17;
  logic                                             scored_x17;
  logic       [   HEAD_INDEX_W-1:0]                 head_index_x17;
  logic       [         PAIR_W-1:0]                 pair_x17;
  logic       [    CANDIDATE_W-1:0]                 candidate_x17;
  summary_t                                         summary_x17;
  result_t                                          eg_x17;
  logic       [        FLAGS_W-1:0]                 flags_x17;
  logic       [ HEADER_NIBBLES-1:0][SIDEBAND_W-1:0] header_x17;
  logic       [HEADER_NIBBLE_W-1:0]                 header_nibble_x17;
  held_word_t                                       formed_x17;
  logic       [          CRC_W-1:0]                 crc_run_x17;
  logic       [          CRC_W-1:0]                 crc_base_x17;
  logic       [          CRC_W-1:0]                 crc_next_x17;
  logic                                             crc_done_x17;

  held_word_t [     SENT_DEPTH-1:0]                 sent_hold;
  held_word_t [     SENT_DEPTH-1:0]                 sent_next;
  logic       [     SENT_DEPTH-1:0]                 sent_valid;
  logic       [     POSITION_W-1:0]                 sent_index_x25;
  held_word_t                                       sent_x25;
  logic       [  JETS_PER_WORD-1:0]                 jet_pass_bits_x25;
  logic                                             eg_pass_bit_x25;
  logic       [     PASS_INC_W-1:0]                 jet_passes_x26;
  logic       [     PASS_INC_W-1:0]                 eg_passes_x26;

  tag_t                                             tag_unused;

  logic                                             tx_valid_x26;
  logic       [     POSITION_W-1:0]                 tx_index_x26;
  held_word_t                                       tx_word_x26;

  // frame epoch and configured bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_x2 <= 1'b0;
    end else begin
      first_x2 <= rx_slot_x1.in_frame && rx_slot_x1.first;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_slot_x1.in_frame && rx_slot_x1.first) begin
      first_position_x2 <= rx_slot_x1.position;
    end
  end

  always_ff @(posedge clk) begin
    if (first_x2) begin
      pending_epoch_x2      <= store_epoch;
      pending_configured_x2 <= store_configured;
    end
  end

  // hold of the taken words
  always_ff @(posedge clk) begin
    raw_hold[0] <= rx_slot_x1.payload[LINE_W-1:0];
    for (int stage = 1; stage < RAW_DEPTH; stage++) begin
      raw_hold[stage] <= raw_hold[stage-1];
    end
  end

  // The bits that only words 0 to 3 and the flag words carry are kept by position instead of
  // in the hold. The next frame writes a position at the end of the cycle in which this
  // frame's word of that position is in the crc stage, at the earliest.
  always_ff @(posedge clk) begin
    for (int word = 0; word < HEAD_WORDS; word++) begin
      if (rx_slot_x1.in_frame && (rx_slot_x1.position == POSITION_W'(word))) begin
        head_top_x17[word]  <= rx_slot_x1.payload[PAYLOAD_W-1-:TOP_W];
        head_tick_x17[word] <= rx_slot_x1.sideband;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_slot_x1.in_frame && (rx_slot_x1.position == FLAGS_HIGH_POSITION)) begin
      flags_forward_x17[FLAGS_FORWARD_W-1-:FLAGS_HIGH_W] <= rx_slot_x1.sideband[FLAGS_HIGH_W-1:0];
    end
    if (rx_slot_x1.in_frame && (rx_slot_x1.position == FLAGS_LAST)) begin
      flags_forward_x17[SIDEBAND_W-1:0] <= rx_slot_x1.sideband;
    end
  end

  // crc stage position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_x17   <= 1'b0;
      position_x17 <= '0;
    end else if (rx_framer_end_x1.valid) begin
      active_x17   <= 1'b1;
      position_x17 <= '0;
    end else if (active_x17) begin
      active_x17   <= position_x17 != LAST_POSITION;
      position_x17 <= position_x17 + POSITION_W'(1);
    end
  end

  // The hold is not cleared by reset, so the words before a back-dated first slot are
  // zeroed by position in the crc stage instead of by the in-frame bit at the input.
  always_ff @(posedge clk) begin
    if (rx_framer_end_x1.valid) begin
      missing_x17 <= rx_slot_x1.first ? rx_slot_x1.position : first_position_x2;
      error_x17 <= rx_framer_end_x1.crc_error || rx_framer_end_x1.framing_error ||
          rx_framer_end_x1.lane_id_error;
    end
  end

  always_ff @(posedge clk) begin
    if (active_x17 && (position_x17 == '0)) begin
      lane_id_x17 <= ctrl_framer_tx_lane_id;
    end
  end

  // Moved one slot into the crc stage, after this frame's stage-2 capture (word 15 as first
  // slot) and before the next frame's.
  always_ff @(posedge clk) begin
    if (active_x17 && (position_x17 == EPOCH_MOVE_POSITION)) begin
      epoch_x17      <= pending_epoch_x2;
      configured_x17 <= pending_configured_x2;
    end
  end

  // results by candidate
  // e/gamma candidate k from 4 to 7 shares the register of jet k - 1. For every depth that
  // jet is read in the crc stage no later than the cycle in which the e/gamma result
  // arrives, and the e/gamma result no later than the cycle in which the next frame's
  // jet result arrives.
  always_ff @(posedge clk) begin
    for (int candidate = 0; candidate < JETS_PER_FRAME; candidate++) begin
      if (score_framer_tag_res.in_frame &&
          ((score_framer_tag_res.position == POSITION_W'(candidate)) ||
           ((candidate + 1 >= EG_OWN) && (candidate + 1 < JETS_PER_FRAME) &&
            (score_framer_tag_res.position == POSITION_W'(EG_FIRST + candidate + 1))))) begin
        jet_result_x17[candidate] <= score_framer_result_res;
      end
    end
    for (int candidate = 0; candidate < EG_OWN; candidate++) begin
      if (score_framer_tag_res.in_frame &&
          (score_framer_tag_res.position == POSITION_W'(EG_FIRST + candidate))) begin
        eg_result_x17[candidate] <= score_framer_result_res;
      end
    end
  end

  // results go by position alone
  assign tag_unused = score_framer_tag_res;

  // output word
  assign taken_x17 = position_x17 >= missing_x17;
  assign scored_x17 = configured_x17 && !error_x17;
  assign head_index_x17 = position_x17[HEAD_INDEX_W-1:0];
  assign pair_x17 = position_x17[PAIR_W-1:0];
  assign candidate_x17 = position_x17[CANDIDATE_W-1:0];

  always_comb begin
    summary_x17 = '0;
    if (scored_x17) begin
      summary_x17.even = jet_result_x17[{pair_x17, 1'b0}];
      summary_x17.odd  = jet_result_x17[{pair_x17, 1'b1}];
    end
    if (position_x17 == SUMMARY_FIRST) begin
      summary_x17.epoch = epoch_x17;
    end

    eg_x17 = '0;
    if (scored_x17 && (candidate_x17 < CANDIDATE_W'(EG_OWN))) begin
      eg_x17 = eg_result_x17[candidate_x17[HEAD_INDEX_W-1:0]];
    end else if (scored_x17) begin
      eg_x17 = jet_result_x17[candidate_x17-CANDIDATE_W'(1)];
    end

    flags_x17 = '0;
    flags_x17[FLAG_INPUT_ERROR] = error_x17;
    flags_x17[FLAG_UNCONFIGURED] = !configured_x17;
    if (taken_x17) begin
      flags_x17[FLAGS_FORWARD_W-1:0] = flags_forward_x17;
    end

    // sideband of words 4 to 7, lane id and flags
    header_x17 = {lane_id_x17, flags_x17};
    header_nibble_x17 = HEADER_NIBBLE_W'(FLAGS_LAST - position_x17);

    formed_x17 = '0;
    if (taken_x17) begin
      formed_x17.payload[LINE_W-1:0] = raw_hold[RAW_DEPTH-1];
    end
    if (position_x17 >= EG_POSITION) begin
      formed_x17.payload[EG_RESULT_LSB+:RESULT_W] = eg_x17;
    end else if (position_x17 >= SUMMARY_FIRST) begin
      formed_x17.payload[SUMMARY_LSB+:SUMMARY_W] = summary_x17;
      formed_x17.sideband = header_x17[header_nibble_x17];
    end else if (taken_x17) begin
      formed_x17.payload[PAYLOAD_W-1-:TOP_W] = head_top_x17[head_index_x17];
      formed_x17.sideband = head_tick_x17[head_index_x17];
    end
  end

  // output crc
  assign crc_base_x17 = (position_x17 == '0) ? CRC_INIT : crc_run_x17;
  assign crc_next_x17 = wv_crc_pkg::crc32_step(crc_base_x17, {position_x17, formed_x17});
  assign crc_done_x17 = active_x17 && (position_x17 == LAST_POSITION);

  always_ff @(posedge clk) begin
    if (active_x17) begin
      crc_run_x17 <= crc_next_x17;
    end
  end

  // words after the crc stage
  // When word 15 is in the crc stage, words 8 to 14 are in the first seven sent stages,
  // so the crc nibbles are written into them on their way out.
  always_comb begin
    sent_next[0] = formed_x17;
    for (int stage = 1; stage < SENT_DEPTH; stage++) begin
      sent_next[stage] = sent_hold[stage-1];
    end
    if (crc_done_x17) begin
      for (int word = 0; word < CRC_WORDS; word++) begin
        sent_next[word].sideband = crc_next_x17[SIDEBAND_W*word+:SIDEBAND_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    sent_hold <= sent_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid <= '0;
    end else begin
      sent_valid <= {sent_valid[SENT_DEPTH-2:0], active_x17};
    end
  end

  assign sent_x25 = sent_hold[SENT_DEPTH-1];
  assign sent_index_x25 = tx_valid_x26 ? tx_index_x26 + POSITION_W'(1) : '0;

  // pass counts
  assign jet_pass_bits_x25 = ((sent_index_x25 >= SUMMARY_FIRST) && (sent_index_x25 < EG_POSITION)) ?
      {sent_x25.payload[JET_PASS_HIGH], sent_x25.payload[JET_PASS_LOW]} : '0;
  assign eg_pass_bit_x25 = (sent_index_x25 >= EG_POSITION) && sent_x25.payload[EG_PASS];

  always_ff @(posedge clk) begin
    if (sent_valid[SENT_DEPTH-1]) begin
      jet_passes_x26 <= ((sent_index_x25 == '0) ? '0 : jet_passes_x26) +
          PASS_INC_W'(jet_pass_bits_x25[0]) + PASS_INC_W'(jet_pass_bits_x25[1]);
      eg_passes_x26 <= ((sent_index_x25 == '0) ? '0 : eg_passes_x26) + PASS_INC_W'(eg_pass_bit_x25);
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_x26 <= 1'b0;
      tx_index_x26 <= '0;
    end else begin
      tx_valid_x26 <= sent_valid[SENT_DEPTH-1];
      tx_index_x26 <= sent_index_x25;
    end
  end

  always_ff @(posedge clk) begin
    tx_word_x26 <= sent_x25;
  end

  assign tx_valid = tx_valid_x26;
  assign tx_data = {tx_index_x26, tx_word_x26.payload};
  assign tx_sideband = tx_word_x26.sideband;

  assign framer_ctrl_frame_out = tx_valid_x26 && (tx_index_x26 == '0);
  assign framer_ctrl_passes_valid = tx_valid_x26 && (tx_index_x26 == LAST_POSITION);
  assign framer_ctrl_jet_passes = jet_passes_x26;
  assign framer_ctrl_eg_passes = eg_passes_x26;

endmodule
