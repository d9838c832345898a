module wv_bdt_hold_formal
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::PAYLOAD_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pkg::SB_CRC_FIRST;
  import wv_bdt_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rst_sync_n,
    input logic                   rx_valid,
    input logic  [    DATA_W-1:0] rx_data,
    input logic  [SIDEBAND_W-1:0] rx_sideband,
    input logic                   rx_running,
    input logic  [POSITION_W-1:0] rx_expect,
    input logic  [POSITION_W-1:0] rx_start_max_index,
    input slot_t                  rx_slot_x1,
    input logic                   tx_valid,
    input logic  [    DATA_W-1:0] tx_data,
    input logic  [SIDEBAND_W-1:0] tx_sideband
);

  // cycles from the slot of input word k to output word k
  localparam int unsigned HOLD_DELAY = WORDS_PER_FRAME - 1 + LATENCY;
  localparam int unsigned AGE_W = $clog2(HOLD_DELAY + 1);
  localparam int unsigned FLAG_WORDS = SB_CRC_FIRST - RESULT_SUMMARY_FIRST - 1;
  localparam logic [FLAG_WORDS*SIDEBAND_W-1:0] FLAGS_FORWARDED = (1 << FLAGS_FORWARD_W) - 1;

  logic                  started = 1'b0;

  // left undriven, so the solver picks it freely in every cycle
  logic                  track_now;

  logic                  slot;
  logic                  slot_first;
  logic [POSITION_W-1:0] slot_position;
  logic                  slot_taken;
  logic                  slot_last;
  logic                  word_due;
  logic [POSITION_W-1:0] word_due_index;

  logic                  tracking;
  logic [     AGE_W-1:0] age;
  logic                  record_slot;
  logic                  record_taken;
  logic [POSITION_W-1:0] record_position;
  logic [ PAYLOAD_W-1:0] record_payload;
  logic [SIDEBAND_W-1:0] record_sideband;

  logic                  due;
  logic [POSITION_W-1:0] tx_index;
  logic [ PAYLOAD_W-1:0] payload_mask;
  logic [SIDEBAND_W-1:0] sideband_mask;
  logic [ PAYLOAD_W-1:0] expected_payload;
  logic [SIDEBAND_W-1:0] expected_sideband;

  // payload and sideband bits that output word p carries as taken
  function automatic logic [PAYLOAD_W-1:0] forwarded_payload(input logic [POSITION_W-1:0] p);
    if (p < POSITION_W'(RESULT_SUMMARY_FIRST)) begin
      return '1;
    end
    if (p < POSITION_W'(EG_FIRST)) begin
      return PAYLOAD_W'((64'd1 << SUMMARY_LSB) - 1);
    end
    return PAYLOAD_W'((64'd1 << EG_RESULT_LSB) - 1);
  endfunction

  function automatic logic [SIDEBAND_W-1:0] forwarded_sideband(input logic [POSITION_W-1:0] p);
    logic [POSITION_W-1:0] nibble;
    if (p < POSITION_W'(RESULT_SUMMARY_FIRST)) begin
      return '1;
    end
    if ((p <= POSITION_W'(RESULT_SUMMARY_FIRST)) || (p >= POSITION_W'(SB_CRC_FIRST))) begin
      return '0;
    end
    nibble = POSITION_W'(SB_CRC_FIRST - 1) - p;
    return SIDEBAND_W'(FLAGS_FORWARDED >> (SIDEBAND_W * nibble));
  endfunction

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // frames on the rx pins
  wv_bdt_slots_formal u_slots (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .rx_valid          (rx_valid),
      .rx_index          (rx_data[DATA_W-1-:POSITION_W]),
      .rx_running        (rx_running),
      .rx_expect         (rx_expect),
      .rx_start_max_index(rx_start_max_index),
      .rx_slot_x1        (rx_slot_x1),
      .tx_valid          (tx_valid),
      .tx_index          (tx_index),
      .slot              (slot),
      .slot_first        (slot_first),
      .slot_position     (slot_position),
      .slot_taken        (slot_taken),
      .slot_last         (slot_last),
      .word_due          (word_due),
      .word_due_index    (word_due_index)
  );

  // one cycle on the pins, chosen freely, is followed to the tx pins
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      tracking <= 1'b0;
      age      <= '0;
    end else if (!tracking && (age == '0) && track_now) begin
      tracking <= 1'b1;
      age      <= AGE_W'(1);
    end else if (tracking) begin
      tracking <= age != AGE_W'(HOLD_DELAY);
      age      <= age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking && (age == '0) && track_now) begin
      record_slot     <= slot;
      record_taken    <= slot_taken;
      record_position <= slot_position;
      record_payload  <= rx_data[PAYLOAD_W-1:0];
      record_sideband <= rx_sideband;
    end
  end

  // A cycle that no frame covers when it is on the pins can still be a slot of a frame that
  // starts later, back-dated, and then its word must leave as zero.
  assign due = tracking && (age == AGE_W'(HOLD_DELAY));
  assign tx_index = tx_data[DATA_W-1-:POSITION_W];
  assign payload_mask = forwarded_payload(tx_index);
  assign sideband_mask = forwarded_sideband(tx_index);
  assign expected_payload = record_taken ? record_payload : '0;
  assign expected_sideband = record_taken ? record_sideband : '0;

  always_comb begin
    if (rst_sync_n && due) begin
      if (record_slot) begin
        assert (tx_valid);
        assert (tx_index == record_position);
      end
      if (tx_valid) begin
        assert ((tx_data[PAYLOAD_W-1:0] & payload_mask) == (expected_payload & payload_mask));
        assert ((tx_sideband & sideband_mask) == (expected_sideband & sideband_mask));
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_sync_n && due) begin
      cover (tx_valid && !record_slot);
      cover (tx_valid && record_taken && (tx_index == POSITION_W'(SB_CRC_FIRST - 1)));
    end
  end

endmodule

bind wv_bdt_top wv_bdt_hold_formal u_hold_formal (
    .clk               (clk),
    .rst_n             (rst_n),
    .rst_sync_n        (rst_sync_n),
    .rx_valid          (rx_valid),
    .rx_data           (rx_data),
    .rx_sideband       (rx_sideband),
    .rx_running        (u_frame_rx.running_x0),
    .rx_expect         (u_frame_rx.expect_x0),
    .rx_start_max_index(u_frame_rx.start_max_index_x0),
    .rx_slot_x1        (rx_slot_x1),
    .tx_valid          (tx_valid),
    .tx_data           (tx_data),
    .tx_sideband       (tx_sideband)
);
