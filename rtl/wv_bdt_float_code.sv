module wv_bdt_float_code
  import wv_bdt_pkg::CODE_IN_W;
  import wv_bdt_pkg::CODE_EXP_W;
  import wv_bdt_pkg::CODE_MANT_W;
  import wv_bdt_pkg::feature_t;
(
    input  logic     [CODE_IN_W-1:0] value,
    output feature_t                 code
);

  // the highest set bit from bit 8 up wins
  always_comb begin
    code = feature_t'(value[CODE_MANT_W-1:0]);
    for (int lead = CODE_MANT_W; lead < CODE_IN_W; lead++) begin
      if (value[lead]) begin
        code = {CODE_EXP_W'(lead - (CODE_MANT_W - 1)), value[lead-1-:CODE_MANT_W]};
      end
    end
  end

endmodule
