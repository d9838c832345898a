module wv_bdt_frame_rx_checker
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::PAYLOAD_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pkg::CRC_W;
  import wv_pkg::CRC_MSG_W;
  import wv_pkg::CRC_POLY;
  import wv_pkg::CRC_INIT;
  import wv_pkg::SB_LANE_ID;
  import wv_pkg::SB_CRC_FIRST;
  import wv_bdt_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rx_valid,
    input logic        [    DATA_W-1:0] rx_data,
    input logic        [SIDEBAND_W-1:0] rx_sideband,
    input logic        [SIDEBAND_W-1:0] ctrl_rx_lane_id,
    input slot_t                        rx_slot_x1,
    input frame_sums_t                  rx_features_sums,
    input frame_end_t                   rx_framer_end_x1,
    input rx_events_t                   rx_ctrl_events
);

  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(WORDS_PER_FRAME - 1);
  localparam int unsigned GAP_W = 5;
  localparam logic [GAP_W-1:0] GAP_NONE = '1;

  logic                         in_frame;
  logic                         first;
  logic        [POSITION_W-1:0] position;
  logic                         running;
  logic                         last;
  logic        [POSITION_W-1:0] pin_index;
  logic        [POSITION_W-1:0] pin_index_q;
  logic                         pin_valid_q;
  logic        [ PAYLOAD_W-1:0] pin_payload_q;
  logic        [SIDEBAND_W-1:0] pin_sideband_q;
  logic                         taken;

  logic        [     GAP_W-1:0] gap;
  logic                         missing_q;
  logic                         missing;
  logic        [     CRC_W-1:0] crc_q;
  logic        [     CRC_W-1:0] crc;
  logic        [     CRC_W-1:0] sent_crc_q;
  logic        [     CRC_W-1:0] sent_crc;
  logic                         lane_id_good_q;
  logic        [      ET_W-1:0] region_et_q;
  logic        [      ET_W-1:0] em_et_q;
  logic                         sums_due;
  logic                         sums_seen;
  frame_sums_t                  sums_expected;
  logic                         any_error;

  assign in_frame = rx_slot_x1.in_frame;
  assign first = rx_slot_x1.first;
  assign position = rx_slot_x1.position;
  assign last = in_frame && (position == LAST_POSITION);
  assign running = in_frame && !first;
  assign pin_index = rx_data[DATA_W-1-:POSITION_W];
  assign any_error = rx_framer_end_x1.crc_error || rx_framer_end_x1.framing_error ||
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

  // the pins of the cycle before, which the input register now shows
  always_ff @(posedge clk) begin
    pin_valid_q    <= rx_valid;
    pin_index_q    <= pin_index;
    pin_payload_q  <= rx_data[PAYLOAD_W-1:0];
    pin_sideband_q <= rx_sideband;
  end

  assign taken = in_frame && pin_valid_q && (pin_index_q == position);

  // cycles since the last word-15 slot in the input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap <= GAP_NONE;
    end else if (last) begin
      gap <= GAP_W'(1);
    end else if (gap != GAP_NONE) begin
      gap <= gap + GAP_W'(1);
    end
  end

  // frame checks by a bit-serial crc
  assign missing = first ? (position != '0) : (missing_q || !taken);
  assign crc = crc_of(
      (position == '0) ? CRC_INIT : crc_q,
      {
        position,
        rx_slot_x1.payload,
        (position < POSITION_W'(SB_CRC_FIRST)) ? rx_slot_x1.sideband : SIDEBAND_W'(0)
      }
  );
  assign sent_crc = {sent_crc_q[CRC_W-SIDEBAND_W-1:0], rx_slot_x1.sideband};

  always_ff @(posedge clk) begin
    if (in_frame) begin
      missing_q  <= missing;
      crc_q      <= crc;
      sent_crc_q <= sent_crc;
    end
    if (in_frame && (position == POSITION_W'(SB_LANE_ID))) begin
      lane_id_good_q <= rx_slot_x1.sideband == ctrl_rx_lane_id;
    end
  end

  // region sums as the frame's words 0 to 2 were taken
  always_ff @(posedge clk) begin
    if (in_frame && first) begin
      region_et_q <= (position == '0) ? rx_slot_x1.payload[SUMMARY_LSB+:ET_W] : '0;
      em_et_q     <= (position == POSITION_W'(1)) ? rx_slot_x1.payload[SUMMARY_LSB+:ET_W] : '0;
    end else if (in_frame && (position == POSITION_W'(1))) begin
      em_et_q <= rx_slot_x1.payload[SUMMARY_LSB+:ET_W];
    end
  end

  // the sums register has no reset, so it is compared only once it has been loaded
  initial sums_seen = 1'b0;

  always @(posedge clk) if (sums_due) sums_seen <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_due <= 1'b0;
    end else begin
      sums_due <= in_frame && ((position == POSITION_W'(2)) ||
          (first && (position > POSITION_W'(2))));
    end
  end

  always_ff @(posedge clk) begin
    if (in_frame && (position == POSITION_W'(2))) begin
      sums_expected <= '{
          region_et: first ? '0 : region_et_q,
          em_et: first ? '0 : em_et_q,
          ht: rx_slot_x1.payload[SUMMARY_LSB+:HT_W]
      };
    end else if (in_frame && first) begin
      sums_expected <= '0;
    end
  end

  // a reset low from time 0 has no falling edge, so the checks wait for one clock in reset
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_idle_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !in_frame && (rx_ctrl_events == '0) &&
      !rx_framer_end_x1.valid)
  else $error("frame receiver takes a word during reset");

  a_positions_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_frame && !last |=> running && (position == $past(
      position
  ) + POSITION_W'(1)))
  else $error("frame receiver slot positions do not count up within a frame");

  a_running_follows :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> $past(in_frame && !last))
  else $error("frame receiver continues a frame that was not running");

  a_first_on_its_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      first |-> in_frame && pin_valid_q && (pin_index_q == position))
  else $error("frame receiver starts a frame on no word or at another position");

  a_back_date_after_frame :
  assert property (@(posedge clk) disable iff (!rst_n) first |-> GAP_W'(position) < gap)
  else $error("frame receiver back-dates a start into the previous frame");

  a_idle_word_starts_or_strays :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !running |-> ((first || rx_ctrl_events.stray) == pin_valid_q) &&
      !(first && rx_ctrl_events.stray))
  else $error("frame receiver word outside a frame neither starts one nor is a stray");

  a_stray_only_when_no_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_events.stray |-> !in_frame && (GAP_W'(pin_index_q) >= gap))
  else $error("frame receiver counts a stray that could start a frame");

  a_slot_as_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_frame |-> taken ? (rx_slot_x1.payload == pin_payload_q) &&
      (rx_slot_x1.sideband == pin_sideband_q) : (rx_slot_x1.payload == '0) &&
      (rx_slot_x1.sideband == '0))
  else $error("frame receiver slot is not the word as taken");

  a_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_events.lost == (running && pin_valid_q && (pin_index_q == '0)))
  else $error("frame receiver lost-frame event wrong");

  a_frame_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_events.frame_in == (in_frame && first))
  else $error("frame receiver frame-in event not with the first slot");

  a_end_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) rx_framer_end_x1.valid == last)
  else $error("frame receiver end not with position 15");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rx_framer_end_x1.crc_error, rx_framer_end_x1.framing_error, rx_framer_end_x1.lane_id_error}
  ) && (!any_error || rx_framer_end_x1.valid))
  else $error("frame receiver end has more than one error, or one without an end");

  a_framing_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      last |-> rx_framer_end_x1.framing_error == missing)
  else $error("frame receiver framing error does not match the words taken");

  a_crc_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      last && !missing |-> rx_framer_end_x1.crc_error == (crc != sent_crc))
  else $error("frame receiver crc error does not match the frame");

  a_lane_id_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      last && !missing && (crc == sent_crc) |-> rx_framer_end_x1.lane_id_error == !lane_id_good_q)
  else $error("frame receiver lane-id error does not match the register");

  a_error_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_ctrl_events.crc_error == rx_framer_end_x1.crc_error) &&
      (rx_ctrl_events.framing_error ==
       (rx_framer_end_x1.framing_error || rx_framer_end_x1.lane_id_error)))
  else $error("frame receiver error events not with the frame's end");

  a_error_events_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_events.crc_error || rx_ctrl_events.framing_error |=>
      !rx_ctrl_events.crc_error && !rx_ctrl_events.framing_error)
  else $error("frame receiver error event wider than one cycle");

  a_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
      sums_due |-> rx_features_sums == sums_expected)
  else $error("frame receiver region sums wrong");

  a_sums_held :
  assert property (@(posedge clk) disable iff (!rst_n) sums_seen && !sums_due |-> $stable(
      rx_features_sums
  ))
  else $error("frame receiver region sums change outside their load");

endmodule

bind wv_bdt_frame_rx wv_bdt_frame_rx_checker u_frame_rx_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .rx_valid        (rx_valid),
    .rx_data         (rx_data),
    .rx_sideband     (rx_sideband),
    .ctrl_rx_lane_id (ctrl_rx_lane_id),
    .rx_slot_x1      (rx_slot_x1),
    .rx_features_sums(rx_features_sums),
    .rx_framer_end_x1(rx_framer_end_x1),
    .rx_ctrl_events  (rx_ctrl_events)
);
