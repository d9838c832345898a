module wv_bdt_frame_rx
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::PAYLOAD_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pkg::CRC_W;
  import wv_pkg::CRC_INIT;
  import wv_pkg::SB_LANE_ID;
  import wv_pkg::SB_CRC_FIRST;
  import wv_bdt_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         rx_valid,
    input  logic        [    DATA_W-1:0] rx_data,
    input  logic        [SIDEBAND_W-1:0] rx_sideband,
    input  logic        [SIDEBAND_W-1:0] ctrl_rx_lane_id,
    output slot_t                        rx_slot_x1,
    output frame_sums_t                  rx_features_sums,
    output frame_end_t                   rx_framer_end_x1,
    output rx_events_t                   rx_ctrl_events
);

  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(WORDS_PER_FRAME - 1);
  localparam logic [POSITION_W-1:0] REGION_ET_POSITION = POSITION_W'(0);
  localparam logic [POSITION_W-1:0] EM_ET_POSITION = POSITION_W'(1);
  localparam logic [POSITION_W-1:0] HT_POSITION = POSITION_W'(2);
  localparam logic [POSITION_W-1:0] LANE_ID_POSITION = POSITION_W'(SB_LANE_ID);
  localparam logic [POSITION_W-1:0] CRC_FIRST_POSITION = POSITION_W'(SB_CRC_FIRST);
  localparam int unsigned HISTORY_W = CRC_W - SIDEBAND_W;

  logic                  running_x0;
  logic [POSITION_W-1:0] expect_x0;
  logic [POSITION_W-1:0] start_max_index_x0;
  logic [POSITION_W-1:0] index_x0;
  logic                  start_x0;
  logic                  taken_x0;
  logic                  stray_x0;
  logic                  lost_x0;
  logic                  slot_in_frame_x0;
  logic [POSITION_W-1:0] slot_position_x0;
  logic                  slot_last_x0;

  logic                  in_frame_x1;
  logic                  first_x1;
  logic [POSITION_W-1:0] position_x1;
  logic [ PAYLOAD_W-1:0] payload_x1;
  logic [SIDEBAND_W-1:0] sideband_x1;
  logic                  broken_x1;
  logic                  stray_x1;
  logic                  lost_x1;

  logic [     CRC_W-1:0] crc_run_x1;
  logic [     CRC_W-1:0] crc_base_x1;
  logic [SIDEBAND_W-1:0] crc_nibble_x1;
  logic [     CRC_W-1:0] crc_next_x1;
  logic [ HISTORY_W-1:0] crc_history_x1;
  logic                  crc_match_x1;
  logic                  lane_id_match_x1;
  logic                  end_x1;

  logic [      ET_W-1:0] region_et_hold_x1;
  logic [      ET_W-1:0] em_et_hold_x1;

  // slot on the pins
  assign index_x0 = rx_data[DATA_W-1-:POSITION_W];
  assign start_x0 = !running_x0 && rx_valid && (index_x0 <= start_max_index_x0);
  assign stray_x0 = !running_x0 && rx_valid && (index_x0 > start_max_index_x0);
  assign taken_x0 = start_x0 || (running_x0 && rx_valid && (index_x0 == expect_x0));

  // a running frame has passed its word-0 slot, so an index of 0 here is an early frame
  assign lost_x0 = running_x0 && rx_valid && (index_x0 == '0);

  assign slot_in_frame_x0 = start_x0 || running_x0;
  assign slot_position_x0 = start_x0 ? index_x0 : expect_x0;
  assign slot_last_x0 = slot_in_frame_x0 && (slot_position_x0 == LAST_POSITION);

  // frame tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_x0 <= 1'b0;
    end else begin
      running_x0 <= slot_in_frame_x0 && !slot_last_x0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_x0 <= '0;
    end else if (slot_in_frame_x0) begin
      expect_x0 <= slot_position_x0 + POSITION_W'(1);
    end
  end

  // A start with index k is back-dated by k cycles and must begin after the last word-15
  // slot, so the bound grows by one a cycle from 0 after that slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_max_index_x0 <= LAST_POSITION;
    end else if (slot_last_x0) begin
      start_max_index_x0 <= '0;
    end else if (start_max_index_x0 != LAST_POSITION) begin
      start_max_index_x0 <= start_max_index_x0 + POSITION_W'(1);
    end
  end

  // input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_x1 <= 1'b0;
      first_x1    <= 1'b0;
      position_x1 <= '0;
    end else begin
      in_frame_x1 <= slot_in_frame_x0;
      first_x1    <= start_x0;
      position_x1 <= slot_position_x0;
    end
  end

  always_ff @(posedge clk) begin
    payload_x1  <= taken_x0 ? rx_data[PAYLOAD_W-1:0] : '0;
    sideband_x1 <= taken_x0 ? rx_sideband : '0;
  end

  assign rx_slot_x1 = '{
          in_frame: in_frame_x1,
          first: first_x1,
          position: position_x1,
          payload: payload_x1,
          sideband: sideband_x1
      };

  // missing words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      broken_x1 <= 1'b0;
    end else if (start_x0) begin
      broken_x1 <= index_x0 != '0;
    end else if (running_x0) begin
      broken_x1 <= broken_x1 || !taken_x0;
    end
  end

  // input crc
  assign crc_base_x1 = (position_x1 == '0) ? CRC_INIT : crc_run_x1;
  assign crc_nibble_x1 = (position_x1 < CRC_FIRST_POSITION) ? sideband_x1 : '0;
  assign crc_next_x1 = wv_crc_pkg::crc32_step(
      crc_base_x1, {position_x1, payload_x1, crc_nibble_x1}
  );
  assign crc_match_x1 = crc_next_x1 == {crc_history_x1, sideband_x1};

  always_ff @(posedge clk) begin
    if (in_frame_x1) begin
      crc_run_x1     <= crc_next_x1;
      crc_history_x1 <= {crc_history_x1[HISTORY_W-SIDEBAND_W-1:0], sideband_x1};
    end
  end

  // lane id check
  always_ff @(posedge clk) begin
    if (in_frame_x1 && (position_x1 == LANE_ID_POSITION)) begin
      lane_id_match_x1 <= sideband_x1 == ctrl_rx_lane_id;
    end
  end

  // frame outcome
  assign end_x1 = in_frame_x1 && (position_x1 == LAST_POSITION);

  assign rx_framer_end_x1 = '{
          valid: end_x1,
          crc_error: end_x1 && !broken_x1 && !crc_match_x1,
          framing_error: end_x1 && broken_x1,
          lane_id_error: end_x1 && !broken_x1 && crc_match_x1 && !lane_id_match_x1
      };

  // region sums
  // The sums register changes only once word 2 is in, because the previous frame's
  // candidate 15 can still be reading it in that same cycle.
  always_ff @(posedge clk) begin
    if (in_frame_x1 && (position_x1 == REGION_ET_POSITION)) begin
      region_et_hold_x1 <= payload_x1[SUMMARY_LSB+:ET_W];
    end else if (in_frame_x1 && first_x1) begin
      region_et_hold_x1 <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_frame_x1 && (position_x1 == EM_ET_POSITION)) begin
      em_et_hold_x1 <= payload_x1[SUMMARY_LSB+:ET_W];
    end
  end

  always_ff @(posedge clk) begin
    if (in_frame_x1 && (position_x1 == HT_POSITION)) begin
      rx_features_sums <= '{
          region_et: first_x1 ? '0 : region_et_hold_x1,
          em_et: first_x1 ? '0 : em_et_hold_x1,
          ht: payload_x1[SUMMARY_LSB+:HT_W]
      };
    end else if (in_frame_x1 && first_x1 && (position_x1 > HT_POSITION)) begin
      rx_features_sums <= '0;
    end
  end

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stray_x1 <= 1'b0;
      lost_x1  <= 1'b0;
    end else begin
      stray_x1 <= stray_x0;
      lost_x1  <= lost_x0;
    end
  end

  assign rx_ctrl_events = '{
          frame_in: in_frame_x1 && first_x1,
          crc_error: rx_framer_end_x1.crc_error,
          framing_error: rx_framer_end_x1.framing_error || rx_framer_end_x1.lane_id_error,
          stray: stray_x1,
          lost: lost_x1
      };

endmodule
