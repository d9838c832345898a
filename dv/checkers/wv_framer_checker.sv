module wv_framer_checker
  import wv_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  engine_framer_valid,
    input logic [     ROW_W-1:0] engine_framer_row,
    input logic                  framer_ctrl_frame_sent,
    input logic                  tx_valid,
    input logic [    DATA_W-1:0] tx_data,
    input logic [SIDEBAND_W-1:0] tx_sideband
);

  // the last row of a tick reaches the framer three cycles before word 0 leaves
  localparam int unsigned LAST_ROW_TO_WORD0 = 3;

  logic                                       last_row;
  logic                                       word0;
  logic [          ROW_W-1:0]                 index;
  logic [WORDS_PER_FRAME-2:0][    DATA_W-1:0] data_q;
  logic [WORDS_PER_FRAME-2:0][SIDEBAND_W-1:0] sideband_q;
  logic                                       crc_good;

  assign last_row = engine_framer_valid && (engine_framer_row == ROW_W'(NUM_ROWS - 1));
  assign index = tx_data[DATA_W-1-:ROW_W];
  assign word0 = tx_valid && (index == '0);

  function automatic logic [CRC_W-1:0] crc_of(input logic [CRC_W-1:0] crc,
                                              input logic [CRC_MSG_W-1:0] block);
    for (int i = CRC_MSG_W - 1; i >= 0; i--) begin
      crc = {crc[CRC_W-2:0], 1'b0} ^ ((crc[CRC_W-1] ^ block[i]) ? CRC_POLY : '0);
    end
    return crc;
  endfunction

  // words 0 to 14 of the frame on the pins, checked with word 15
  always_ff @(posedge clk) begin
    if (tx_valid && (index != ROW_W'(WORDS_PER_FRAME - 1))) begin
      data_q[index]     <= tx_data;
      sideband_q[index] <= tx_sideband;
    end
  end

  always_comb begin
    logic [CRC_W-1:0] crc;
    logic [CRC_W-1:0] sent;
    crc = CRC_INIT;
    for (int w = 0; w < WORDS_PER_FRAME - 1; w++) begin
      crc = crc_of(crc, {data_q[w], (w < SB_CRC_FIRST) ? sideband_q[w] : 4'h0});
    end
    crc = crc_of(crc, {tx_data, 4'h0});
    for (int w = SB_CRC_FIRST; w < WORDS_PER_FRAME - 1; w++) begin
      sent[CRC_W-1-SIDEBAND_W*(w-SB_CRC_FIRST)-:SIDEBAND_W] = sideband_q[w];
    end
    sent[SIDEBAND_W-1:0] = tx_sideband;
    crc_good = crc == sent;
  end

  // a reset that starts low in simulation has no falling edge, so its flops clear on the first clock
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_idle_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !tx_valid && !framer_ctrl_frame_sent)
  else $error("framer sends during reset");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_row |-> ##LAST_ROW_TO_WORD0 word0 && framer_ctrl_frame_sent)
  else $error("framer word 0 not at the fixed latency after the last row");

  a_one_frame_per_tick :
  assert property (@(posedge clk) disable iff (!rst_n) word0 |-> $past(last_row, LAST_ROW_TO_WORD0))
  else $error("framer word 0 without a tick");

  a_sent_with_word0 :
  assert property (@(posedge clk) disable iff (!rst_n) framer_ctrl_frame_sent == word0)
  else $error("framer frame sent pulse not with word 0");

  a_starts_at_word0 :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !$past(tx_valid) |-> word0)
  else $error("framer frame starts past word 0");

  a_words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && (index != ROW_W'(WORDS_PER_FRAME - 1)) |=> tx_valid &&
      (index == $past(
      index
  ) + ROW_W'(1)))
  else $error("framer words not consecutive");

  a_frame_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && (index == ROW_W'(WORDS_PER_FRAME - 1)) |-> crc_good)
  else $error("framer CRC does not match the frame");

endmodule

bind wv_framer wv_framer_checker u_framer_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .engine_framer_valid   (engine_framer_valid),
    .engine_framer_row     (engine_framer_row),
    .framer_ctrl_frame_sent(framer_ctrl_frame_sent),
    .tx_valid              (tx_valid),
    .tx_data               (tx_data),
    .tx_sideband           (tx_sideband)
);
