module wv_cover_solver_column
  import wv_pkg::*;
#(
    parameter int unsigned QUOT_W = SOLVE_W - COEF_FRAC
) (
    input logic                     clk,
    input logic                     pipe_column_load_s0,
    input logic                     pipe_column_load_s3,
    input logic                     sat_s0,
    input logic signed [ SUB_W-1:0] s_diff_s0,
    input logic signed [ SUB_W-1:0] c_diff_s0,
    input logic signed [QUOT_W-1:0] e_quot_s3,
    input logic signed [QUOT_W-1:0] f_quot_s3,
    input logic        [   E_W-1:0] e_clamp_s3
);

  // pedestals and saturation
  c_saturated :
  cover property (@(posedge clk) pipe_column_load_s0 && sat_s0);

  c_scintillation_below_pedestal :
  cover property (@(posedge clk) pipe_column_load_s0 && s_diff_s0 < 0);

  c_cherenkov_below_pedestal :
  cover property (@(posedge clk) pipe_column_load_s0 && c_diff_s0 < 0);

  // negative solves and clamps
  c_e_negative :
  cover property (@(posedge clk) pipe_column_load_s3 && e_quot_s3 < 0);

  c_e_over_range :
  cover property (@(posedge clk) pipe_column_load_s3 && e_quot_s3 > $signed(QUOT_W'({E_W{1'b1}})));

  c_f_negative :
  cover property (@(posedge clk) pipe_column_load_s3 && e_quot_s3 > 0 && f_quot_s3 < 0);

  c_f_above_e :
  cover property (@(posedge clk) pipe_column_load_s3 && e_quot_s3 > 0 && f_quot_s3 > $signed(
      QUOT_W'(e_clamp_s3)
  ));

endmodule

bind wv_solver_column wv_cover_solver_column #(
    .QUOT_W(QUOT_W)
) u_cover (
    .clk                (clk),
    .pipe_column_load_s0(pipe_column_load_s0),
    .pipe_column_load_s3(pipe_column_load_s3),
    .sat_s0             (sat_s0),
    .s_diff_s0          (s_diff_s0),
    .c_diff_s0          (c_diff_s0),
    .e_quot_s3          (e_quot_s3),
    .f_quot_s3          (f_quot_s3),
    .e_clamp_s3         (e_clamp_s3)
);
