module wv_pf_calo_slots
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::TICK_W;
  import wv_pkg::FLAGS_W;
  import wv_pkg::SB_TICK_FIRST;
  import wv_pkg::SB_FLAGS_FIRST;
  import wv_bdt_pkg::POSITION_W;
  import wv_bdt_pkg::slot_t;
  import wv_bdt_pkg::frame_end_t;
  import wv_pf_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  slot_t                          calo_rx_slot_x1,
    input  frame_end_t                     calo_rx_end_x1,
    output object_t      [NUM_OBJECTS-1:0] front_core_objects,
    output logic         [     TICK_W-1:0] calo_reader_tick,
    output logic                           calo_reader_lane_error,
    output logic                           calo_reader_error,
    output calo_events_t                   front_ctrl_calo_events
);

  localparam int unsigned TICK_NIBBLES = TICK_W / SIDEBAND_W;
  localparam int unsigned FLAGS_LAST = SB_FLAGS_FIRST + FLAGS_W / SIDEBAND_W - 1;
  localparam logic [POSITION_W-1:0] LANE_ERROR_POSITION =
      POSITION_W'(FLAGS_LAST - IN_FLAG_LANE_ERROR / SIDEBAND_W);
  localparam int unsigned LANE_ERROR_BIT = IN_FLAG_LANE_ERROR % SIDEBAND_W;
  localparam logic [POSITION_W-1:0] UPSTREAM_POSITION =
      POSITION_W'(FLAGS_LAST - IN_FLAG_UPSTREAM_ERROR / SIDEBAND_W);
  localparam int unsigned UPSTREAM_BIT = IN_FLAG_UPSTREAM_ERROR % SIDEBAND_W;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [J_W-1:0]   value;
  } jet_t;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [G_W-1:0]   value;
  } eg_t;

  logic                                    taken_clear_x1;
  jet_t                                    jet_x1;
  eg_t                                     eg_x1;
  logic                                    jet_valid_x1;
  logic                                    eg_valid_x1;
  logic [ NUM_OBJECTS-1:0]                 word_load_x1;
  logic [TICK_NIBBLES-1:0]                 tick_load_x1;
  logic                                    lane_error_load_x1;
  logic [      TICK_W-1:0]                 tick_x1;
  logic                                    lane_error_x1;
  logic                                    bad_x1;
  logic                                    error_x1;

  logic [ NUM_OBJECTS-2:0]                 valid_fill;
  jet_t [    NUM_JETS-1:0]                 jet_fill;
  eg_t  [      NUM_EG-2:0]                 eg_fill;
  logic [TICK_NIBBLES-1:0][SIDEBAND_W-1:0] tick_fill;
  logic                                    lane_error_fill;
  logic                                    upstream_fill;

  logic [ NUM_OBJECTS-1:0]                 valid_shown;
  jet_t [    NUM_JETS-1:0]                 jet_shown;
  eg_t  [      NUM_EG-1:0]                 eg_shown;
  logic [      TICK_W-1:0]                 tick_shown;
  logic                                    lane_error_shown;
  logic                                    error_shown;

  // word decode
  assign jet_x1 = '{
          row: calo_rx_slot_x1.payload[JET_ROW_LSB+:ROW_W],
          col: calo_rx_slot_x1.payload[JET_COL_LSB+:COL_W],
          value: calo_rx_slot_x1.payload[JET_VALUE_LSB+:J_W]
      };

  assign eg_x1 = '{
          row: calo_rx_slot_x1.payload[EG_ROW_LSB+:ROW_W],
          col: calo_rx_slot_x1.payload[EG_COL_LSB+:COL_W],
          value: calo_rx_slot_x1.payload[EG_G_LSB+:G_W]
      };

  assign jet_valid_x1 = calo_rx_slot_x1.payload[JET_VALID_BIT];
  assign eg_valid_x1 = calo_rx_slot_x1.payload[EG_VALID_BIT];

  always_comb begin
    for (int word = 0; word < NUM_OBJECTS; word++) begin
      word_load_x1[word] = calo_rx_slot_x1.in_frame &&
          (calo_rx_slot_x1.position == POSITION_W'(word));
    end
  end

  // fill slot
  // The tick nibbles and the lane-error flag of words that a back-dated start skipped are
  // cleared at the first slot, because those words count as zero. Objects are left alone,
  // since such a frame has a framing error and shows every object invalid.
  always_comb begin
    for (int nibble = 0; nibble < TICK_NIBBLES; nibble++) begin
      tick_load_x1[nibble] = calo_rx_slot_x1.in_frame &&
          (calo_rx_slot_x1.position >= POSITION_W'(SB_TICK_FIRST + nibble)) &&
          (calo_rx_slot_x1.first ||
           (calo_rx_slot_x1.position == POSITION_W'(SB_TICK_FIRST + nibble)));
    end
  end

  assign lane_error_load_x1 = calo_rx_slot_x1.in_frame &&
      (calo_rx_slot_x1.position >= LANE_ERROR_POSITION) &&
      (calo_rx_slot_x1.first || (calo_rx_slot_x1.position == LANE_ERROR_POSITION));

  always_ff @(posedge clk) begin
    for (int jet = 0; jet < NUM_JETS; jet++) begin
      if (word_load_x1[jet]) begin
        valid_fill[jet] <= jet_valid_x1;
        jet_fill[jet]   <= jet_x1;
      end
    end
    for (int eg = 0; eg < NUM_EG - 1; eg++) begin
      if (word_load_x1[EG_FIRST+eg]) begin
        valid_fill[EG_FIRST+eg] <= eg_valid_x1;
        eg_fill[eg]             <= eg_x1;
      end
    end
    for (int nibble = 0; nibble < TICK_NIBBLES; nibble++) begin
      if (tick_load_x1[nibble]) begin
        tick_fill[TICK_NIBBLES-1-nibble] <=
            (calo_rx_slot_x1.position == POSITION_W'(SB_TICK_FIRST + nibble)) ?
            calo_rx_slot_x1.sideband : '0;
      end
    end
    if (lane_error_load_x1) begin
      lane_error_fill <= (calo_rx_slot_x1.position == LANE_ERROR_POSITION) &&
          calo_rx_slot_x1.sideband[LANE_ERROR_BIT];
    end
  end

  // A frame that starts after word 6 keeps the flag of an older frame here, but it has a
  // framing error, so the flag is not looked at.
  always_ff @(posedge clk) begin
    if (word_load_x1[UPSTREAM_POSITION]) begin
      upstream_fill <= calo_rx_slot_x1.sideband[UPSTREAM_BIT];
    end
  end

  // frame at its outcome
  // A frame that starts on its word 15 clears its tick and flag only at the end of that
  // cycle, so they are cleared on the way out as well.
  assign taken_clear_x1 = calo_rx_slot_x1.first;
  assign tick_x1 = taken_clear_x1 ? '0 : tick_fill;
  assign lane_error_x1 = !taken_clear_x1 && lane_error_fill;

  assign bad_x1 = calo_rx_end_x1.crc_error || calo_rx_end_x1.framing_error ||
      calo_rx_end_x1.lane_id_error;
  assign error_x1 = bad_x1 || upstream_fill;

  assign front_ctrl_calo_events = '{
          upstream_error: calo_rx_end_x1.valid && !bad_x1 && upstream_fill
      };

  // shown slot
  // The whole frame moves here at its outcome, word 15 straight from the input register,
  // and stays until the next outcome. The valid bits are stored with the calo input error
  // applied and are cleared by reset, so no object is valid before the first frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_shown <= '0;
    end else if (calo_rx_end_x1.valid) begin
      valid_shown <= {eg_valid_x1, valid_fill} & {NUM_OBJECTS{!error_x1}};
    end
  end

  always_ff @(posedge clk) begin
    if (calo_rx_end_x1.valid) begin
      jet_shown        <= jet_fill;
      eg_shown         <= {eg_x1, eg_fill};
      tick_shown       <= tick_x1;
      lane_error_shown <= lane_error_x1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_shown <= 1'b1;
    end else if (calo_rx_end_x1.valid) begin
      error_shown <= error_x1;
    end
  end

  // objects to the pass core
  always_comb begin
    for (int jet = 0; jet < NUM_JETS; jet++) begin
      front_core_objects[jet] = '{
          valid: valid_shown[jet],
          row: jet_shown[jet].row,
          col: jet_shown[jet].col,
          energy: jet_shown[jet].value
      };
    end
    for (int eg = 0; eg < NUM_EG; eg++) begin
      front_core_objects[EG_FIRST+eg] = '{
          valid: valid_shown[EG_FIRST+eg],
          row: eg_shown[eg].row,
          col: eg_shown[eg].col,
          energy: ENERGY_W'(eg_shown[eg].value)
      };
    end
  end

  // header fields to the pass reader
  // A pass that starts in the cycle of the outcome (a track wait of 0) takes them before
  // the frame has moved to the shown slot.
  assign calo_reader_tick = calo_rx_end_x1.valid ? tick_x1 : tick_shown;
  assign calo_reader_lane_error = calo_rx_end_x1.valid ? lane_error_x1 : lane_error_shown;
  assign calo_reader_error = calo_rx_end_x1.valid ? error_x1 : error_shown;

endmodule
