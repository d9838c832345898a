module wv_bdt_features
  import wv_bdt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  slot_t                          rx_slot_x1,
    input  frame_sums_t                    rx_features_sums,
    output tag_t                           features_engine_tag_l0,
    output feature_t    [NUM_FEATURES-1:0] features_engine_values_l0
);

  localparam int unsigned CLASS_BIT = $clog2(EG_FIRST);

  // the class is position bit 3 and is not held apart
  typedef struct packed {
    logic                  in_frame;
    logic                  first;
    logic                  valid;
    logic [POSITION_W-1:0] position;
  } stage_tag_t;

  // code holds code(J) of a jet or code(F3) of an e/gamma cluster
  typedef struct packed {
    feature_t         code;
    logic [COL_W-1:0] column;
    logic [ROW_W-1:0] row;
    logic             saturated;
    logic             isolated;
  } candidate_t;

  typedef struct packed {
    feature_t region_et;
    feature_t em_et;
    feature_t ht;
  } sums_code_t;

  logic                           eg_x1;
  logic                           candidate_valid_x1;
  stage_tag_t                     tag_x1;
  logic       [    CODE_IN_W-1:0] code_value_x1;
  feature_t                       code_x1;
  candidate_t                     candidate_x1;

  stage_tag_t                     tag_x2;
  candidate_t                     candidate_x2;

  stage_tag_t                     tag_x3;
  candidate_t                     candidate_x3;

  stage_tag_t                     tag_x4;
  candidate_t                     candidate_x4;
  sums_code_t                     sums_code_x4;

  stage_tag_t                     tag_x5;
  candidate_t                     candidate_x5;
  sums_code_t                     sums_code_x5;
  feature_t                       divisor_code_x5;
  feature_t   [ NUM_FEATURES-1:0] values_x5;

  stage_tag_t                     tag_l0;

  logic                           features_divider_load_x1;
  logic                           features_divider_load_x2;
  logic                           features_divider_load_x3;
  logic                           features_divider_load_x4;
  logic       [          G_W-1:0] divider_features_divisor_x5;
  logic       [EM_FRACTION_W-1:0] divider_features_fraction_x5;

  // tag
  assign eg_x1 = rx_slot_x1.position[CLASS_BIT];
  assign candidate_valid_x1 = eg_x1 ? rx_slot_x1.payload[EG_VALID_BIT] :
      rx_slot_x1.payload[JET_VALID_BIT];

  assign tag_x1 = '{
          in_frame: rx_slot_x1.in_frame,
          first: rx_slot_x1.first,
          valid: rx_slot_x1.in_frame && candidate_valid_x1,
          position: rx_slot_x1.position
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_x2 <= '0;
      tag_x3 <= '0;
      tag_x4 <= '0;
      tag_x5 <= '0;
      tag_l0 <= '0;
    end else begin
      tag_x2 <= tag_x1;
      tag_x3 <= tag_x2;
      tag_x4 <= tag_x3;
      tag_x5 <= tag_x4;
      tag_l0 <= tag_x5;
    end
  end

  // candidate fields
  assign code_value_x1 = eg_x1 ? CODE_IN_W'(rx_slot_x1.payload[EG_F3_LSB+:G_W]) :
      CODE_IN_W'(rx_slot_x1.payload[JET_VALUE_LSB+:J_W]);

  wv_bdt_float_code u_candidate_code (
      .value(code_value_x1),
      .code (code_x1)
  );

  always_comb begin
    candidate_x1.code = code_x1;
    candidate_x1.row = rx_slot_x1.payload[JET_ROW_LSB+:ROW_W];
    candidate_x1.isolated = rx_slot_x1.payload[EG_ISO_BIT];
    if (eg_x1) begin
      candidate_x1.column    = rx_slot_x1.payload[EG_COL_LSB+:COL_W];
      candidate_x1.saturated = rx_slot_x1.payload[EG_SAT_BIT];
    end else begin
      candidate_x1.column    = rx_slot_x1.payload[JET_COL_LSB+:COL_W];
      candidate_x1.saturated = rx_slot_x1.payload[JET_SAT_BIT];
    end
  end

  always_ff @(posedge clk) begin
    if (tag_x1.valid) begin
      candidate_x2 <= candidate_x1;
    end
    if (tag_x2.valid) begin
      candidate_x3 <= candidate_x2;
    end
    if (tag_x3.valid) begin
      candidate_x4 <= candidate_x3;
    end
    if (tag_x4.valid) begin
      candidate_x5 <= candidate_x4;
    end
  end

  // em fraction, run by valid e/gamma clusters only
  assign features_divider_load_x1 = tag_x1.valid && eg_x1;
  assign features_divider_load_x2 = tag_x2.valid && tag_x2.position[CLASS_BIT];
  assign features_divider_load_x3 = tag_x3.valid && tag_x3.position[CLASS_BIT];
  assign features_divider_load_x4 = tag_x4.valid && tag_x4.position[CLASS_BIT];

  wv_bdt_em_divider u_em_divider (
      .clk                         (clk),
      .features_divider_load_x1    (features_divider_load_x1),
      .features_divider_load_x2    (features_divider_load_x2),
      .features_divider_load_x3    (features_divider_load_x3),
      .features_divider_load_x4    (features_divider_load_x4),
      .features_divider_divisor_x1 (rx_slot_x1.payload[EG_G_LSB+:G_W]),
      .features_divider_dividend_x1(rx_slot_x1.payload[EG_F3_LSB+:G_W]),
      .divider_features_divisor_x5 (divider_features_divisor_x5),
      .divider_features_fraction_x5(divider_features_fraction_x5)
  );

  // code(G) is taken from the divider's copy of G at the last stage, so G is held once
  wv_bdt_float_code u_divisor_code (
      .value(CODE_IN_W'(divider_features_divisor_x5)),
      .code (divisor_code_x5)
  );

  // region sums, taken in stage 4
  wv_bdt_float_code u_region_et_code (
      .value(rx_features_sums.region_et),
      .code (sums_code_x4.region_et)
  );

  wv_bdt_float_code u_em_et_code (
      .value(rx_features_sums.em_et),
      .code (sums_code_x4.em_et)
  );

  wv_bdt_float_code u_ht_code (
      .value(rx_features_sums.ht[HT_W-1:HT_SHIFT]),
      .code (sums_code_x4.ht)
  );

  always_ff @(posedge clk) begin
    if (tag_x4.valid) begin
      sums_code_x5 <= sums_code_x4;
    end
  end

  // feature order of each class
  always_comb begin
    if (tag_x5.position[CLASS_BIT]) begin
      values_x5[0] = divisor_code_x5;
      values_x5[1] = candidate_x5.code;
      values_x5[2] = FEATURE_W'(divider_features_fraction_x5);
      values_x5[3] = FEATURE_W'(candidate_x5.isolated);
      values_x5[4] = FEATURE_W'(candidate_x5.saturated);
      values_x5[5] = FEATURE_W'(candidate_x5.column);
      values_x5[6] = sums_code_x5.region_et;
      values_x5[7] = sums_code_x5.ht;
    end else begin
      values_x5[0] = candidate_x5.code;
      values_x5[1] = FEATURE_W'(candidate_x5.column);
      values_x5[2] = FEATURE_W'(candidate_x5.row);
      values_x5[3] = FEATURE_W'(candidate_x5.saturated);
      values_x5[4] = FEATURE_W'(tag_x5.position[CLASS_BIT-1:0]);
      values_x5[5] = sums_code_x5.region_et;
      values_x5[6] = sums_code_x5.em_et;
      values_x5[7] = sums_code_x5.ht;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_x5.valid) begin
      features_engine_values_l0 <= values_x5;
    end
  end

  assign features_engine_tag_l0 = '{
          in_frame: tag_l0.in_frame,
          first: tag_l0.first,
          valid: tag_l0.valid,
          eg: tag_l0.position[CLASS_BIT],
          position: tag_l0.position
      };

endmodule
