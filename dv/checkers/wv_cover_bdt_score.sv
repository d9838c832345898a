module wv_cover_bdt_score
  import wv_bdt_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      in_frame_cs,
    input logic                      first_cs,
    input score_cfg_t                ctrl_score_cfg,
    input score_cfg_t                cfg_shadow,
    input logic                      valid_add,
    input logic signed [SCORE_W-1:0] score_add,
    input logic signed [SCORE_W-1:0] pass_thr_add,
    input logic        [SHIFT_W-1:0] shift_add,
    input logic signed [SCORE_W-1:0] shifted_add,
    input logic                      fits_add
);

  localparam logic signed [SCORE_W-1:0] OUT_MAX = SCORE_W'((1 << (OUT_SCORE_W - 1)) - 1);
  localparam logic signed [SCORE_W-1:0] OUT_MIN = -OUT_MAX - SCORE_W'(1);

  // shadow of thresholds and shifts
  c_shadow_load :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_frame_cs && first_cs && ctrl_score_cfg != cfg_shadow);

  // saturation at both ends, and the ends reached without it
  c_saturated_high :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_add && !fits_add && !shifted_add[SCORE_W-1]);

  c_saturated_low :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_add && !fits_add && shifted_add[SCORE_W-1]);

  c_score_top_fits :
  cover property (@(posedge clk) disable iff (!rst_n) valid_add && shifted_add == OUT_MAX);

  c_score_bottom_fits :
  cover property (@(posedge clk) disable iff (!rst_n) valid_add && shifted_add == OUT_MIN);

  c_shift_largest :
  cover property (@(posedge clk) disable iff (!rst_n) valid_add && shift_add == '1);

  // pass compare
  c_pass_at_equality :
  cover property (@(posedge clk) disable iff (!rst_n) valid_add && score_add == pass_thr_add);

  c_fail_one_below :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_add && score_add == pass_thr_add - SCORE_W'(1));

endmodule

bind wv_bdt_score wv_cover_bdt_score u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_frame_cs   (in_frame_cs),
    .first_cs      (first_cs),
    .ctrl_score_cfg(ctrl_score_cfg),
    .cfg_shadow    (cfg_shadow),
    .valid_add     (valid_add),
    .score_add     (score_add),
    .pass_thr_add  (pass_thr_add),
    .shift_add     (shift_add),
    .shifted_add   (shifted_add),
    .fits_add      (fits_add)
);
