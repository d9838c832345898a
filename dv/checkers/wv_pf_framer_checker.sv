module wv_pf_framer_checker
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pkg::CRC_W;
  import wv_pkg::CRC_MSG_W;
  import wv_pkg::CRC_POLY;
  import wv_pkg::CRC_INIT;
  import wv_pkg::SB_CRC_FIRST;
  import wv_pkg::TICK_W;
  import wv_pf_pkg::*;
#(
    parameter int unsigned TOP_DEPTH = 15,
    parameter int unsigned CHARGED_DEPTH = 13,
    parameter int unsigned DEPTH_W = 5
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              front_framer_start_r1,
    input pass_header_t                      front_framer_header_r1,
    input charged_out_t                      core_framer_charged_r7,
    input logic                              final_framer_valid,
    input logic         [OBJECT_INDEX_W-1:0] final_framer_index,
    input candidate_t                        final_framer_candidate,
    input logic                              framer_ctrl_frame_out,
    input logic                              tx_valid,
    input logic         [        DATA_W-1:0] tx_data,
    input logic         [    SIDEBAND_W-1:0] tx_sideband,
    input logic                              crc_done,
    input logic                              load_start_r22,
    input logic                              load_active_r23,
    input logic                              neutral_load,
    input logic         [       DEPTH_W-1:0] neutral_depth,
    input logic         [       TOP_DEPTH:0] hold_valid
);

  // cycles from the start pulse in p + 1
  localparam int unsigned TX_DELAY = TX_CYCLE - 1;
  localparam int unsigned CHARGED_DELAY = STAGE_CHARGED_OUT - 1;
  localparam int unsigned NEUTRAL_DELAY = HANDOFF_CYCLE + 5;
  localparam int unsigned CHARGED_HISTORY = TX_DELAY - CHARGED_DELAY;
  localparam int unsigned NEUTRAL_HISTORY = TX_DELAY + NEUTRAL_FIRST_WORD - NEUTRAL_DELAY;
  localparam int unsigned POSITION_W = $clog2(WORDS_PER_FRAME);
  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(WORDS_PER_FRAME - 1);

  typedef struct packed {
    logic                      valid;
    logic [OBJECT_INDEX_W-1:0] index;
    candidate_t                candidate;
  } final_t;

  logic         [     POSITION_W-1:0]                 index;
  logic                                               word0;
  logic                                               word_last;
  logic         [WORDS_PER_FRAME-2:0][    DATA_W-1:0] data_q;
  logic         [WORDS_PER_FRAME-2:0][SIDEBAND_W-1:0] sideband_q;
  logic                                               crc_good;
  pass_header_t                                       header_then;
  logic         [  CHARGED_WORDS-1:0][SIDEBAND_W-1:0] header_nibbles;

  logic         [         TX_DELAY:1]                 start_q;
  charged_out_t [  CHARGED_HISTORY:1]                 charged_q;
  final_t       [  NEUTRAL_HISTORY:1]                 final_q;
  pass_header_t [         TX_DELAY:1]                 header_q;
  logic                                               collision;

  assign index = tx_data[DATA_W-1-:POSITION_W];
  assign word0 = tx_valid && (index == '0);
  assign word_last = tx_valid && (index == LAST_POSITION);

  function automatic logic [CRC_W-1:0] crc_of(input logic [CRC_W-1:0] crc_in,
                                              input logic [CRC_MSG_W-1:0] block);
    logic [CRC_W-1:0] value;
    value = crc_in;
    for (int i = CRC_MSG_W - 1; i >= 0; i--) begin
      value = {value[CRC_W-2:0], 1'b0} ^ ((value[CRC_W-1] ^ block[i]) ? CRC_POLY : '0);
    end
    return value;
  endfunction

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
  end

  // a word written at a depth whose upper neighbour moves down into it
  always_comb begin
    collision = load_active_r23 && hold_valid[CHARGED_DEPTH+1];
    if (neutral_load && (neutral_depth < DEPTH_W'(TOP_DEPTH))) begin
      collision = collision || hold_valid[neutral_depth+1'b1];
    end
    if (neutral_load && load_active_r23 && (neutral_depth == DEPTH_W'(CHARGED_DEPTH))) begin
      collision = 1'b1;
    end
  end

  // start pulses and headers of the last cycles, element d being d cycles back
  // Reset clears the pulses, so a start before reset gives no word 0 after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else begin
      start_q <= {start_q[TX_DELAY-1:1], front_framer_start_r1};
    end
  end

  always_ff @(posedge clk) begin
    header_q <= {header_q[TX_DELAY-1:1], front_framer_header_r1};
    charged_q <= {charged_q[CHARGED_HISTORY-1:1], core_framer_charged_r7};
    final_q <= {
      final_q[NEUTRAL_HISTORY-1:1],
      final_t'{final_framer_valid, final_framer_index, final_framer_candidate}
    };
  end

  // header of the start pulse that word 0 belongs to
  always_ff @(posedge clk) begin
    if (word0) begin
      header_then <= header_q[TX_DELAY];
    end
  end

  assign header_nibbles = {
    header_then.tick,
    header_then.out_lane_id,
    SIDEBAND_W'(0),
    3'b000,
    header_then.no_vertex,
    header_then.track_error,
    header_then.track_missing,
    header_then.calo_error,
    header_then.lane_error
  };

  // a reset low from time 0 has no falling edge, so the checks wait for one clock in reset
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_idle_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !tx_valid && !framer_ctrl_frame_out)
  else $error("framer sends during reset");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) start_q[TX_DELAY] |-> word0)
  else $error("framer word 0 not %0d cycles after its start", TX_DELAY);

  a_word0_has_start :
  assert property (@(posedge clk) disable iff (!rst_n) word0 |-> start_q[TX_DELAY])
  else $error("framer word 0 without a start %0d cycles before since reset", TX_DELAY);

  a_frame_out :
  assert property (@(posedge clk) disable iff (!rst_n) framer_ctrl_frame_out == word0)
  else $error("framer frame-out pulse not with word 0");

  a_words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && (index != LAST_POSITION) |=> tx_valid && (index == $past(
      index
  ) + POSITION_W'(1)))
  else $error("framer words not back to back");

  a_starts_at_word0 :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !($past(
      tx_valid
  ) && $past(
      index
  ) != LAST_POSITION) |-> index == '0)
  else $error("framer frame starts past word 0");

  a_tx_known :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> !$isunknown(
      {tx_data, tx_sideband}
  ))
  else $error("framer word %0d unknown", $sampled(index));

  a_crc_before_word8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && (index == POSITION_W'(SB_CRC_FIRST)) |-> $past(
      crc_done
  ))
  else $error("framer crc not complete in the cycle before word %0d", SB_CRC_FIRST);

  a_crc_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      crc_done |=> tx_valid && (index == POSITION_W'(SB_CRC_FIRST)))
  else $error("framer crc complete without word %0d next", SB_CRC_FIRST);

  a_frame_crc :
  assert property (@(posedge clk) disable iff (!rst_n) word_last |-> crc_good)
  else $error("framer crc does not match the frame");

  a_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && (index < POSITION_W'(CHARGED_WORDS)) && (index != '0) |->
      tx_sideband == header_nibbles[3'(CHARGED_WORDS-1)-index[2:0]])
  else $error("framer sideband of word %0d is not the header of its start", $sampled(index));

  a_header_word0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      word0 |-> tx_sideband == header_q[TX_DELAY].tick[TICK_W-1-:SIDEBAND_W])
  else $error("framer word 0 does not carry the tick of its start");

  a_load_has_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_framer_charged_r7.valid && (core_framer_charged_r7.index == TRACK_INDEX_W'(
      NUM_TRACKS - 1
  )) |-> load_start_r22)
  else $error("framer charged candidates of a pass without a start");

  a_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !collision)
  else $error("framer writes a word over another in the hold line");

  // candidates as they arrived, by word
  for (genvar w = 0; w < CHARGED_WORDS; w++) begin : g_charged
    localparam int unsigned DELAY = TX_DELAY + w - CHARGED_DELAY - 2 * w;

    a_charged :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_valid && (index == POSITION_W'(w)) |->
        (charged_q[DELAY] == charged_out_t
'{1'b1, TRACK_INDEX_W'(2 * w), tx_data[CAND_W-1:0]}
    ) && (charged_q[DELAY-1] == charged_out_t
'{1'b1, TRACK_INDEX_W'(2 * w + 1), tx_data[2*CAND_W-1:CAND_W]}
    ))
    else $error("framer word %0d does not carry the charged candidates of its pass", w);
  end

  for (genvar n = 0; n < NUM_OBJECTS / CANDS_PER_WORD; n++) begin : g_neutral
    localparam int unsigned WORD = NEUTRAL_FIRST_WORD + n;
    localparam int unsigned DELAY = TX_DELAY + WORD - NEUTRAL_DELAY - 2 * n;

    a_neutral :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_valid && (index == POSITION_W'(WORD)) |->
        (final_q[DELAY] == final_t
'{1'b1, OBJECT_INDEX_W'(2 * n), tx_data[CAND_W-1:0]}
    ) && (final_q[DELAY-1] == final_t
'{1'b1, OBJECT_INDEX_W'(2 * n + 1), tx_data[2*CAND_W-1:CAND_W]}
    ))
    else $error("framer word %0d does not carry the neutral candidates of its pass", WORD);
  end

endmodule

bind wv_pf_framer wv_pf_framer_checker #(
    .TOP_DEPTH    (TOP_DEPTH),
    .CHARGED_DEPTH(CHARGED_DEPTH),
    .DEPTH_W      (DEPTH_W)
) u_framer_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .front_framer_start_r1 (front_framer_start_r1),
    .front_framer_header_r1(front_framer_header_r1),
    .core_framer_charged_r7(core_framer_charged_r7),
    .final_framer_valid    (final_framer_valid),
    .final_framer_index    (final_framer_index),
    .final_framer_candidate(final_framer_candidate),
    .framer_ctrl_frame_out (framer_ctrl_frame_out),
    .tx_valid              (tx_valid),
    .tx_data               (tx_data),
    .tx_sideband           (tx_sideband),
    .crc_done              (crc_done),
    .load_start_r22        (load_start_r22),
    .load_active_r23       (load_active_r23),
    .neutral_load          (neutral_load),
    .neutral_depth         (neutral_depth),
    .hold_valid            (hold_valid)
);
