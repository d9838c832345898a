module wv_bdt_framer_checker
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::PAYLOAD_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pkg::CRC_W;
  import wv_pkg::CRC_MSG_W;
  import wv_pkg::CRC_POLY;
  import wv_pkg::CRC_INIT;
  import wv_pkg::SB_LANE_ID;
  import wv_pkg::SB_FLAGS_FIRST;
  import wv_pkg::SB_CRC_FIRST;
  import wv_bdt_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input slot_t                       rx_slot_x1,
    input frame_end_t                  rx_framer_end_x1,
    input epoch_t                      store_epoch,
    input logic                        store_configured,
    input tag_t                        score_framer_tag_res,
    input result_t                     score_framer_result_res,
    input logic       [SIDEBAND_W-1:0] ctrl_framer_tx_lane_id,
    input logic                        framer_ctrl_frame_out,
    input logic                        framer_ctrl_passes_valid,
    input logic       [PASS_INC_W-1:0] framer_ctrl_jet_passes,
    input logic       [PASS_INC_W-1:0] framer_ctrl_eg_passes,
    input logic                        tx_valid,
    input logic       [    DATA_W-1:0] tx_data,
    input logic       [SIDEBAND_W-1:0] tx_sideband
);

  // Keep this checker out of line. Verilator would otherwise inline it into the bench's
  // largest evaluation functions, which then compile noticeably slower.
  /*verilator no_inline_module*/

  localparam int unsigned STAGE_TX = WORDS_PER_FRAME - 1 + LATENCY;
  localparam int unsigned TX_DELAY = STAGE_TX - STAGE_RX;
  localparam int unsigned LANE_ID_DELAY = STAGE_TX + SB_LANE_ID - (WORDS_PER_FRAME + 1);
  localparam int unsigned EPOCH_WORD = RESULT_SUMMARY_FIRST;
  // the word that carries flags 7:4
  localparam int unsigned FLAGS_WORD = SB_FLAGS_FIRST + 1;
  localparam int unsigned END_TO_FLAGS = STAGE_TX + FLAGS_WORD - (WORDS_PER_FRAME - 1 + STAGE_RX);
  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(WORDS_PER_FRAME - 1);
  localparam int unsigned JET_FORWARD_W = SUMMARY_LSB;
  localparam int unsigned EG_FORWARD_W = EG_RESULT_LSB;
  localparam int unsigned PASS_BIT = RESULT_W - 1;
  localparam int unsigned HISTORY = TX_DELAY + FLAGS_WORD;
  localparam int unsigned SCORED_DELAY = 2;
  localparam int unsigned SUMMARY_SPARE_W = SUMMARY_W - EPOCH_LSB - $bits(epoch_t);

  logic    [     POSITION_W-1:0]                 index;
  logic                                          word0;
  logic                                          word_last;
  logic                                          end_error;

  slot_t   [       TX_DELAY-1:0]                 slot_q;
  logic    [       TX_DELAY-1:0]                 in_frame_q;
  slot_t                                         slot_then;
  logic                                          in_frame_then;
  logic                                          first_then;
  logic    [      PAYLOAD_W-1:0]                 forward_mask;
  logic    [     SIDEBAND_W-1:0]                 forward_sideband_mask;
  logic    [      PAYLOAD_W-1:0]                 payload_then;
  logic    [     SIDEBAND_W-1:0]                 sideband_then;

  logic    [WORDS_PER_FRAME-2:0][    DATA_W-1:0] data_q;
  logic    [WORDS_PER_FRAME-2:0][SIDEBAND_W-1:0] sideband_q;
  logic                                          crc_good;
  logic    [     PASS_INC_W-1:0]                 jet_passes;
  logic    [     PASS_INC_W-1:0]                 eg_passes;

  result_t [ JETS_PER_FRAME-1:0]                 jet_result_q;
  result_t [ JETS_PER_FRAME-1:0]                 eg_result_q;
  result_t [ JETS_PER_FRAME-1:0]                 jet_snap_q;
  result_t [ JETS_PER_FRAME-1:0]                 eg_snap_q;
  logic                                          first_q;
  logic                                          configured_q;
  logic                                          error_q;
  logic    [   SCORED_DELAY-1:0]                 end_q;
  logic                                          scored_q;
  logic                                          scored_tx_q;
  logic                                          results_good;

  epoch_t  [        HISTORY-1:0]                 epoch_q;
  logic    [        HISTORY-1:0]                 configured_line_q;
  logic    [        HISTORY-1:0][SIDEBAND_W-1:0] lane_id_q;
  logic    [        HISTORY-1:0]                 end_error_q;

  assign index = tx_data[DATA_W-1-:POSITION_W];
  assign word0 = tx_valid && (index == '0);
  assign word_last = tx_valid && (index == LAST_POSITION);
  assign end_error = rx_framer_end_x1.crc_error || rx_framer_end_x1.framing_error ||
      rx_framer_end_x1.lane_id_error;

  function automatic logic [CRC_W-1:0] crc_of(input logic [CRC_W-1:0] crc_in,
                                              input logic [CRC_MSG_W-1:0] block);
    logic [CRC_W-1:0] value;
    value = crc_in;
    for (int i = CRC_MSG_W - 1; i >= 0; i--) begin
      value = {value[CRC_W-2:0], 1'b0} ^ ((value[CRC_W-1] ^ block[i]) ? CRC_POLY : '0);
    end
    return value;
  endfunction

  // input register slots, as many cycles back as a word stays in the framer
  // Reset clears the in-frame bits, because a frame started just after a short reset can
  // reach back over slots of a frame that the reset cut.
  always_ff @(posedge clk) begin
    slot_q[0] <= rx_slot_x1;
    for (int stage = 1; stage < TX_DELAY; stage++) begin
      slot_q[stage] <= slot_q[stage-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= '0;
    end else begin
      in_frame_q <= {in_frame_q[TX_DELAY-2:0], rx_slot_x1.in_frame};
    end
  end

  assign slot_then = slot_q[TX_DELAY-1];
  assign in_frame_then = in_frame_q[TX_DELAY-1];

  // a first slot at position k puts word 0 on the pins TX_DELAY - k cycles later
  always_comb begin
    first_then = 1'b0;
    for (int k = 0; k < WORDS_PER_FRAME; k++) begin
      if (in_frame_q[TX_DELAY-k-1] && slot_q[TX_DELAY-k-1].first &&
          (slot_q[TX_DELAY-k-1].position == POSITION_W'(k))) begin
        first_then = 1'b1;
      end
    end
  end

  // register values and outcomes of past cycles; element d is d + 1 cycles back
  always_ff @(posedge clk) begin
    epoch_q           <= {epoch_q[HISTORY-2:0], store_epoch};
    configured_line_q <= {configured_line_q[HISTORY-2:0], store_configured};
    lane_id_q         <= {lane_id_q[HISTORY-2:0], ctrl_framer_tx_lane_id};
    end_error_q       <= {end_error_q[HISTORY-2:0], end_error};
  end

  // bits sent as taken, by word
  always_comb begin
    forward_mask = '1;
    forward_sideband_mask = '1;
    if (index >= POSITION_W'(EG_FIRST)) begin
      forward_mask = PAYLOAD_W'((64'd1 << EG_FORWARD_W) - 1);
      forward_sideband_mask = '0;
    end else if (index >= POSITION_W'(RESULT_SUMMARY_FIRST)) begin
      forward_mask = PAYLOAD_W'((64'd1 << JET_FORWARD_W) - 1);
      forward_sideband_mask = (index == POSITION_W'(SB_CRC_FIRST - 1)) ? '1 :
          (index == POSITION_W'(FLAGS_WORD)) ?
          SIDEBAND_W'((1 << (FLAGS_FORWARD_W - SIDEBAND_W)) - 1) : '0;
    end
    payload_then  = in_frame_then ? slot_then.payload : '0;
    sideband_then = in_frame_then ? slot_then.sideband : '0;
  end

  // words 0 to 14 of the frame on the pins, checked with word 15
  always_ff @(posedge clk) begin
    if (tx_valid && (index != LAST_POSITION)) begin
      data_q[index]     <= tx_data;
      sideband_q[index] <= tx_sideband;
    end
  end

  always_comb begin
    logic [CRC_W-1:0] crc;
    logic [CRC_W-1:0] sent;
    crc = CRC_INIT;
    for (int w = 0; w < WORDS_PER_FRAME - 1; w++) begin
      crc = crc_of(crc, {data_q[w], (w < SB_CRC_FIRST) ? sideband_q[w] : SIDEBAND_W'(0)});
    end
    crc = crc_of(crc, {tx_data, SIDEBAND_W'(0)});
    for (int w = SB_CRC_FIRST; w < WORDS_PER_FRAME - 1; w++) begin
      sent[CRC_W-1-SIDEBAND_W*(w-SB_CRC_FIRST)-:SIDEBAND_W] = sideband_q[w];
    end
    sent[SIDEBAND_W-1:0] = tx_sideband;
    crc_good = crc == sent;

    jet_passes = '0;
    for (int w = RESULT_SUMMARY_FIRST; w < EG_FIRST; w++) begin
      jet_passes = jet_passes + PASS_INC_W'(data_q[w][SUMMARY_LSB+PASS_BIT]) +
          PASS_INC_W'(data_q[w][SUMMARY_LSB+RESULT_W+PASS_BIT]);
    end
    eg_passes = PASS_INC_W'(tx_data[EG_RESULT_LSB+PASS_BIT]);
    for (int w = EG_FIRST; w < WORDS_PER_FRAME - 1; w++) begin
      eg_passes = eg_passes + PASS_INC_W'(data_q[w][EG_RESULT_LSB+PASS_BIT]);
    end
  end

  // results by candidate, kept for the frame once its last jet and last e/gamma arrive
  always_ff @(posedge clk) begin
    for (int candidate = 0; candidate < JETS_PER_FRAME; candidate++) begin
      if (score_framer_tag_res.in_frame &&
          (score_framer_tag_res.position == POSITION_W'(candidate))) begin
        jet_result_q[candidate] <= score_framer_result_res;
      end
      if (score_framer_tag_res.in_frame &&
          (score_framer_tag_res.position == POSITION_W'(EG_FIRST + candidate))) begin
        eg_result_q[candidate] <= score_framer_result_res;
      end
    end
    if (score_framer_tag_res.in_frame &&
        (score_framer_tag_res.position == POSITION_W'(JETS_PER_FRAME - 1))) begin
      jet_snap_q <= {score_framer_result_res, jet_result_q[JETS_PER_FRAME-2:0]};
    end
    if (score_framer_tag_res.in_frame && (score_framer_tag_res.position == LAST_POSITION)) begin
      eg_snap_q <= {score_framer_result_res, eg_result_q[JETS_PER_FRAME-2:0]};
    end
  end

  // whether the frame is scored, passed on until its word 0 leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b0;
      end_q   <= '0;
    end else begin
      first_q <= rx_slot_x1.in_frame && rx_slot_x1.first;
      end_q   <= {end_q[SCORED_DELAY-2:0], rx_framer_end_x1.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (first_q) begin
      configured_q <= store_configured;
    end
    if (rx_framer_end_x1.valid) begin
      error_q <= end_error;
    end
    if (end_q[SCORED_DELAY-1]) begin
      scored_q <= configured_q && !error_q;
    end
    if (word0) begin
      scored_tx_q <= scored_q;
    end
  end

  always_comb begin
    logic [PAYLOAD_W-1:0] payload;
    logic [$clog2(JETS_PER_FRAME)-1:0] candidate;
    logic [$clog2(JETS_PER_FRAME)-2:0] pair_index;
    logic [2*RESULT_W-1:0] pair;
    logic [2*RESULT_W-1:0] pair_expected;
    payload = tx_data[PAYLOAD_W-1:0];
    candidate = index[$clog2(JETS_PER_FRAME)-1:0];
    pair_index = index[$clog2(JETS_PER_FRAME)-2:0];
    pair = payload[SUMMARY_LSB+:2*RESULT_W];
    pair_expected = scored_tx_q ? {jet_snap_q[{pair_index, 1'b1}], jet_snap_q[{pair_index, 1'b0}]} :
        '0;
    results_good = 1'b1;
    if (index >= POSITION_W'(EG_FIRST)) begin
      results_good = payload[EG_RESULT_LSB+:RESULT_W] == (scored_tx_q ? eg_snap_q[candidate] : '0);
    end else if (index >= POSITION_W'(RESULT_SUMMARY_FIRST)) begin
      results_good = (pair == pair_expected) && (payload[PAYLOAD_W-1-:SUMMARY_SPARE_W] == '0) &&
          ((index == POSITION_W'(EPOCH_WORD)) ||
           (payload[SUMMARY_LSB+EPOCH_LSB+:$bits(epoch_t)] == '0));
    end
  end

  // a reset low from time 0 has no falling edge, so the checks wait for one clock in reset
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_idle_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !tx_valid && !framer_ctrl_frame_out &&
      !framer_ctrl_passes_valid)
  else $error("framer sends during reset");

  for (genvar k = 0; k < WORDS_PER_FRAME; k++) begin : g_first
    logic first_here;

    assign first_here = rx_slot_x1.in_frame && rx_slot_x1.first &&
        (rx_slot_x1.position == POSITION_W'(k));

    a_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_here |-> ##(TX_DELAY - k) word0 && framer_ctrl_frame_out)
    else $error("framer word 0 not at the fixed latency after a first slot at position %0d", k);

    a_epoch :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_here |-> ##(TX_DELAY - k + EPOCH_WORD) tx_valid &&
        (index == POSITION_W'(EPOCH_WORD)) &&
        (tx_data[SUMMARY_LSB+EPOCH_LSB+:$bits(
        epoch_t
    )] == epoch_q[TX_DELAY-k+EPOCH_WORD-2]))
    else $error("framer epoch is not the one of stage 2 of the first slot");

    a_unconfigured :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_here |-> ##(TX_DELAY - k + FLAGS_WORD) tx_valid &&
        (index == POSITION_W'(FLAGS_WORD)) &&
        (tx_sideband[FLAG_UNCONFIGURED-SIDEBAND_W] ==
         !configured_line_q[TX_DELAY-k+FLAGS_WORD-2]))
    else $error("framer unconfigured flag is not the one of stage 2 of the first slot");
  end

  a_word0_has_first :
  assert property (@(posedge clk) disable iff (!rst_n) word0 |-> first_then)
  else $error("framer word 0 without a first slot");

  a_words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && (index != LAST_POSITION) |=> tx_valid && (index == $past(
      index
  ) + POSITION_W'(1)))
  else $error("framer words not consecutive");

  a_starts_at_word0 :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !($past(
      tx_valid
  ) && $past(
      index
  ) != LAST_POSITION) |-> index == '0)
  else $error("framer frame starts past word 0");

  a_word_from_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && in_frame_then |-> index == slot_then.position)
  else $error("framer word not at the fixed latency after its slot");

  a_word_as_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid |-> ((tx_data[PAYLOAD_W-1:0] & forward_mask) == (payload_then & forward_mask)) &&
      ((tx_sideband & forward_sideband_mask) == (sideband_then & forward_sideband_mask)))
  else $error("framer word %0d not sent as taken", index);

  a_frame_out :
  assert property (@(posedge clk) disable iff (!rst_n) framer_ctrl_frame_out == word0)
  else $error("framer frame-out pulse not with word 0");

  a_passes_valid :
  assert property (@(posedge clk) disable iff (!rst_n) framer_ctrl_passes_valid == word_last)
  else $error("framer pass counts not with word 15");

  a_pass_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      framer_ctrl_passes_valid |-> (framer_ctrl_jet_passes == jet_passes) &&
      (framer_ctrl_eg_passes == eg_passes))
  else $error("framer pass counts do not match the frame");

  a_frame_crc :
  assert property (@(posedge clk) disable iff (!rst_n) word_last |-> crc_good)
  else $error("framer crc does not match the frame");

  a_lane_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && (index == POSITION_W'(SB_LANE_ID)) |->
      tx_sideband == lane_id_q[LANE_ID_DELAY-1])
  else $error("framer lane id is not the register value of the cycle after the frame's end");

  a_flags_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && (index == POSITION_W'(FLAGS_WORD - 1)) |-> tx_sideband == '0)
  else $error("framer flags 11:8 not zero");

  a_input_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_framer_end_x1.valid |-> ##END_TO_FLAGS tx_valid && (index == POSITION_W'(FLAGS_WORD)) &&
      (tx_sideband[FLAG_INPUT_ERROR-SIDEBAND_W] == end_error_q[END_TO_FLAGS-1]) &&
      !tx_sideband[SIDEBAND_W-1])
  else $error("framer input error flag wrong");

  a_results :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> results_good)
  else $error("framer result fields of word %0d wrong", index);

endmodule

bind wv_bdt_framer wv_bdt_framer_checker u_framer_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .rx_slot_x1              (rx_slot_x1),
    .rx_framer_end_x1        (rx_framer_end_x1),
    .store_epoch             (store_epoch),
    .store_configured        (store_configured),
    .score_framer_tag_res    (score_framer_tag_res),
    .score_framer_result_res (score_framer_result_res),
    .ctrl_framer_tx_lane_id  (ctrl_framer_tx_lane_id),
    .framer_ctrl_frame_out   (framer_ctrl_frame_out),
    .framer_ctrl_passes_valid(framer_ctrl_passes_valid),
    .framer_ctrl_jet_passes  (framer_ctrl_jet_passes),
    .framer_ctrl_eg_passes   (framer_ctrl_eg_passes),
    .tx_valid                (tx_valid),
    .tx_data                 (tx_data),
    .tx_sideband             (tx_sideband)
);
