module wv_cover_bdt_features
  import wv_bdt_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     candidate_valid_x1,
    input logic     [CODE_IN_W-1:0] code_value_x1,
    input logic                     features_divider_load_x1,
    input logic     [      G_W-1:0] divisor_x1,
    input logic     [      G_W-1:0] dividend_x1,
    input logic                     sums_valid_x4,
    input feature_t                 region_et_code_x4
);

  localparam logic [CODE_IN_W-1:0] LINEAR_TOP = CODE_IN_W'((1 << (CODE_MANT_W + 1)) - 1);
  localparam feature_t CODE_FULL = '1;

  // em fraction
  c_em_fraction_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      features_divider_load_x1 && divisor_x1 != '0 && dividend_x1 > divisor_x1);

  c_em_fraction_f3_equal_g :
  cover property (@(posedge clk) disable iff (!rst_n)
      features_divider_load_x1 && divisor_x1 != '0 && dividend_x1 == divisor_x1);

  c_em_fraction_g_zero :
  cover property (@(posedge clk) disable iff (!rst_n) features_divider_load_x1 && divisor_x1 == '0);

  c_em_fraction_g_zero_f3_set :
  cover property (@(posedge clk) disable iff (!rst_n)
      features_divider_load_x1 && divisor_x1 == '0 && dividend_x1 != '0);

  // float code on either side of its first exponent step, and at full scale
  c_code_linear_top :
  cover property (@(posedge clk) disable iff (!rst_n)
      candidate_valid_x1 && code_value_x1 == LINEAR_TOP);

  c_code_first_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      candidate_valid_x1 && code_value_x1 == LINEAR_TOP + CODE_IN_W'(1));

  c_region_et_code_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      sums_valid_x4 && region_et_code_x4 == CODE_FULL);

endmodule

bind wv_bdt_features wv_cover_bdt_features u_cover (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .candidate_valid_x1      (tag_x1.valid),
    .code_value_x1           (code_value_x1),
    .features_divider_load_x1(features_divider_load_x1),
    .divisor_x1              (rx_slot_x1.payload[EG_G_LSB+:G_W]),
    .dividend_x1             (rx_slot_x1.payload[EG_F3_LSB+:G_W]),
    .sums_valid_x4           (tag_x4.valid),
    .region_et_code_x4       (sums_code_x4.region_et)
);
