module wv_cover_pf_finalizer
  import wv_pf_pkg::*;
#(
    parameter int unsigned SCALED_W = 16
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          active_r23,
    input logic                          is_eg_r23,
    input logic                          object_valid_r23,
    input logic                          puppi_en_r23,
    input logic       [      CODE_W-1:0] code_r23,
    input logic       [      CODE_W-1:0] alpha_zero_r23,
    input logic       [      NUM_EG-1:0] covered_r23,
    input logic                          valid_r24,
    input logic                          puppi_en_r24,
    input logic                          object_valid_r24,
    input logic       [    SCALED_W-1:0] scaled_r24,
    input logic       [  RESIDUAL_W-1:0] residual_full_r24,
    input logic                          valid_r27,
    input logic                          eligible_r27,
    input logic       [NEUTRAL_PT_W-1:0] weighted_r27,
    input logic       [NEUTRAL_PT_W-1:0] out_pt_min_r27,
    input logic                          final_framer_valid,
    input candidate_t                    final_framer_candidate
);

  localparam int unsigned SLOPE_SHIFT = 4;
  localparam logic [NEUTRAL_PT_W-1:0] CAND_PT_MAX = NEUTRAL_PT_W'((1 << CAND_PT_W) - 1);

  logic                weighted_object;
  logic [SCALED_W-1:0] weight_unclamped;

  assign weighted_object  = valid_r24 && puppi_en_r24 && object_valid_r24;
  assign weight_unclamped = scaled_r24 >> SLOPE_SHIFT;

  // neutral candidate types
  c_neutral_hadron :
  cover property (@(posedge clk) disable iff (!rst_n)
      final_framer_valid && final_framer_candidate.kind == TYPE_NEUTRAL_HADRON);

  c_photon :
  cover property (@(posedge clk) disable iff (!rst_n)
      final_framer_valid && final_framer_candidate.kind == TYPE_PHOTON);

  c_neutral_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      final_framer_valid && final_framer_candidate.kind == TYPE_EMPTY);

  c_neutral_below_out_pt_min :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_r27 && eligible_r27 && weighted_r27 < out_pt_min_r27);

  // weights clamped at 0 and at 256, and exactly 256 from the slope
  c_weight_clamped_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      active_r23 && puppi_en_r23 && object_valid_r23 && code_r23 < alpha_zero_r23);

  c_weight_clamped_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      weighted_object && weight_unclamped > SCALED_W'(WEIGHT_ONE));

  c_weight_exactly_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      weighted_object && weight_unclamped == SCALED_W'(WEIGHT_ONE));

  c_weight_fraction :
  cover property (@(posedge clk) disable iff (!rst_n)
      weighted_object && weight_unclamped != '0 && weight_unclamped < SCALED_W'(WEIGHT_ONE));

  // residuals
  c_residual_negative :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_r24 && object_valid_r24 && residual_full_r24[RESIDUAL_W-1]);

  c_every_cluster_in_jet_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      active_r23 && !is_eg_r23 && object_valid_r23 && &covered_r23);

  // candidate pT at the top of its field, and saturated to it
  c_neutral_pt_top :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_r27 && eligible_r27 && weighted_r27 >= out_pt_min_r27 && weighted_r27 == CAND_PT_MAX);

  c_neutral_pt_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_r27 && eligible_r27 && weighted_r27 >= out_pt_min_r27 && weighted_r27 > CAND_PT_MAX);

endmodule

bind wv_pf_finalizer wv_cover_pf_finalizer #(
    .SCALED_W(SCALED_W)
) u_cover (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .active_r23            (active_r23),
    .is_eg_r23             (is_eg_r23),
    .object_valid_r23      (is_eg_r23 ? eg_r23.valid : jet_r23.valid),
    .puppi_en_r23          (copy_cfg.puppi_en),
    .code_r23              (code_r23),
    .alpha_zero_r23        (alpha_zero_r23),
    .covered_r23           (covered_r23),
    .valid_r24             (valid_r24),
    .puppi_en_r24          (puppi_en_r24),
    .object_valid_r24      (object_valid_r24),
    .scaled_r24            (scaled_r24),
    .residual_full_r24     (residual_full_r24),
    .valid_r27             (valid_r27),
    .eligible_r27          (eligible_r27),
    .weighted_r27          (weighted_r27),
    .out_pt_min_r27        (out_pt_min_r27),
    .final_framer_valid    (final_framer_valid),
    .final_framer_candidate(final_framer_candidate)
);
