module wv_bdt_features_checker
  import wv_pkg::PAYLOAD_W;
  import wv_bdt_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           rx_slot_in_frame_x1,
    input logic                           rx_slot_first_x1,
    input logic        [  POSITION_W-1:0] rx_slot_position_x1,
    input logic        [   PAYLOAD_W-1:0] rx_slot_payload_x1,
    input frame_sums_t                    rx_features_sums,
    input tag_t                           features_engine_tag_l0,
    input feature_t    [NUM_FEATURES-1:0] features_engine_values_l0
);

  localparam int unsigned DELAY = STAGE_LEVEL0 - STAGE_RX;
  localparam int unsigned SUMS_DELAY = STAGE_LEVEL0 - STAGE_SUMS;
  localparam int unsigned CLASS_BIT = $clog2(EG_FIRST);

  logic                                          slot_eg;
  logic                                          slot_valid;
  tag_t                                          slot_tag;
  tag_t        [       DELAY-1:0]                tag_q;
  logic        [       DELAY-1:0][PAYLOAD_W-1:0] payload_q;
  frame_sums_t [  SUMS_DELAY-1:0]                sums_q;

  tag_t                                          tag;
  feature_t    [NUM_FEATURES-1:0]                values;
  logic        [   PAYLOAD_W-1:0]                payload;
  frame_sums_t                                   sums;
  logic                                          jet;
  logic                                          eg;
  logic        [NUM_FEATURES-1:0]                jet_holds;
  logic        [NUM_FEATURES-1:0]                eg_holds;

  // the code names an interval of values, and the value must lie in it
  function automatic logic code_holds(input feature_t code, input logic [CODE_IN_W-1:0] value);
    longint unsigned exponent;
    longint unsigned low;
    longint unsigned x;
    x = longint'(value);
    exponent = longint'(code[FEATURE_W-1-:CODE_EXP_W]);
    if (exponent == 0) begin
      return x == longint'(code);
    end
    low = longint'({1'b1, code[CODE_MANT_W-1:0]}) << (exponent - 1);
    return (x >= low) && (x < low + (longint'(1) << (exponent - 1)));
  endfunction

  // fraction * G <= 256 * F3 < (fraction + 1) * G, unless saturated
  function automatic logic fraction_holds(input feature_t fraction, input logic [G_W-1:0] f3,
                                          input logic [G_W-1:0] g);
    longint unsigned scaled;
    longint unsigned divisor;
    longint unsigned quotient;
    longint unsigned top;
    scaled = longint'(f3) << EM_FRACTION_W;
    divisor = longint'(g);
    quotient = longint'(fraction);
    top = (longint'(1) << EM_FRACTION_W) - 1;
    if (divisor == 0) begin
      return quotient == 0;
    end
    if (quotient > top || quotient * divisor > scaled) begin
      return 1'b0;
    end
    return (quotient == top) || (scaled < (quotient + 1) * divisor);
  endfunction

  // expected tag, five stages behind the slot
  assign slot_eg = rx_slot_position_x1[CLASS_BIT];
  assign slot_valid = rx_slot_in_frame_x1 &&
      (slot_eg ? rx_slot_payload_x1[EG_VALID_BIT] : rx_slot_payload_x1[JET_VALID_BIT]);

  assign slot_tag = '{
          in_frame: rx_slot_in_frame_x1,
          first: rx_slot_first_x1,
          valid: slot_valid,
          eg: slot_eg,
          position: rx_slot_position_x1
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[DELAY-2:0], slot_tag};
    end
  end

  // payload of the same slot, and the sums that its candidate saw in stage 4
  always_ff @(posedge clk) begin
    payload_q <= {payload_q[DELAY-2:0], rx_slot_payload_x1};
    sums_q    <= {sums_q[SUMS_DELAY-2:0], rx_features_sums};
  end

  assign tag = features_engine_tag_l0;
  assign values = features_engine_values_l0;
  assign payload = payload_q[DELAY-1];
  assign sums = sums_q[SUMS_DELAY-1];
  assign jet = tag.valid && !tag.eg;
  assign eg = tag.valid && tag.eg;

  // tag
  a_tag_delay :
  assert property (@(posedge clk) disable iff (!rst_n) tag == tag_q[DELAY-1]);

  a_class_bit :
  assert property (@(posedge clk) disable iff (!rst_n) tag.eg == tag.position[CLASS_BIT]);

  a_valid_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tag.valid |-> tag.in_frame);

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tag));

  // only a valid candidate has defined features
  a_values_known :
  assert property (@(posedge clk) disable iff (!rst_n) tag.valid |-> !$isunknown(values));

  // each feature against its field or value
  always_comb begin
    jet_holds[0] = code_holds(values[0], CODE_IN_W'(payload[JET_VALUE_LSB+:J_W]));
    jet_holds[1] = values[1] == FEATURE_W'(payload[JET_COL_LSB+:COL_W]);
    jet_holds[2] = values[2] == FEATURE_W'(payload[JET_ROW_LSB+:ROW_W]);
    jet_holds[3] = values[3] == FEATURE_W'(payload[JET_SAT_BIT]);
    jet_holds[4] = values[4] == FEATURE_W'(tag.position);
    jet_holds[5] = code_holds(values[5], sums.region_et);
    jet_holds[6] = code_holds(values[6], sums.em_et);
    jet_holds[7] = code_holds(values[7], sums.ht[HT_W-1:HT_SHIFT]);
  end

  always_comb begin
    eg_holds[0] = code_holds(values[0], CODE_IN_W'(payload[EG_G_LSB+:G_W]));
    eg_holds[1] = code_holds(values[1], CODE_IN_W'(payload[EG_F3_LSB+:G_W]));
    eg_holds[2] = fraction_holds(values[2], payload[EG_F3_LSB+:G_W], payload[EG_G_LSB+:G_W]);
    eg_holds[3] = values[3] == FEATURE_W'(payload[EG_ISO_BIT]);
    eg_holds[4] = values[4] == FEATURE_W'(payload[EG_SAT_BIT]);
    eg_holds[5] = values[5] == FEATURE_W'(payload[EG_COL_LSB+:COL_W]);
    eg_holds[6] = code_holds(values[6], sums.region_et);
    eg_holds[7] = code_holds(values[7], sums.ht[HT_W-1:HT_SHIFT]);
  end

  for (genvar feature = 0; feature < NUM_FEATURES; feature++) begin : g_feature
    a_jet :
    assert property (@(posedge clk) disable iff (!rst_n) jet |-> jet_holds[feature]);

    a_eg :
    assert property (@(posedge clk) disable iff (!rst_n) eg |-> eg_holds[feature]);
  end

endmodule

bind wv_bdt_features wv_bdt_features_checker u_features_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .rx_slot_in_frame_x1      (rx_slot_x1.in_frame),
    .rx_slot_first_x1         (rx_slot_x1.first),
    .rx_slot_position_x1      (rx_slot_x1.position),
    .rx_slot_payload_x1       (rx_slot_x1.payload),
    .rx_features_sums         (rx_features_sums),
    .features_engine_tag_l0   (features_engine_tag_l0),
    .features_engine_values_l0(features_engine_values_l0)
);
