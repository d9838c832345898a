module wv_pf_float_code
  import wv_pf_pkg::ALPHA_W;
  import wv_pf_pkg::CODE_W;
(
    input  logic [ALPHA_W-1:0] alpha,
    output logic [ CODE_W-1:0] code
);

  localparam int unsigned MANT_W = 3;
  localparam int unsigned EXP_W = CODE_W - MANT_W;

  // the highest set bit from bit 3 up wins
  always_comb begin
    code = CODE_W'(alpha[MANT_W-1:0]);
    for (int lead = MANT_W; lead < ALPHA_W; lead++) begin
      if (alpha[lead]) begin
        code = {EXP_W'(lead - (MANT_W - 1)), alpha[lead-1-:MANT_W]};
      end
    end
  end

endmodule
