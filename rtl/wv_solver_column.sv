module wv_solver_column
  import wv_pkg::*;
(
    input  logic       clk,
    input  logic       pipe_column_load_s0,
    input  logic       pipe_column_load_s1,
    input  logic       pipe_column_load_s2,
    input  logic       pipe_column_load_s3,
    input  raw_tower_t rx_column_raw_s0,
    input  coef_t      bank_column_coef_s0,
    output tower_t     column_hold_tower_s4
);

  localparam logic signed [SOLVE_W-1:0] ROUND_HALF = SOLVE_W'(1) <<< (COEF_FRAC - 1);
  localparam int unsigned QUOT_W = SOLVE_W - COEF_FRAC;

  logic signed [ SUB_W-1:0] s_diff_s0;
  logic signed [ SUB_W-1:0] c_diff_s0;
  logic                     sat_s0;

  logic signed [ SUB_W-1:0] s_diff_s1;
  logic signed [ SUB_W-1:0] c_diff_s1;
  logic                     sat_s1;
  logic        [COEF_W-1:0] a_s_s1;
  logic        [COEF_W-1:0] a_c_s1;
  logic        [COEF_W-1:0] b_s_s1;
  logic        [COEF_W-1:0] b_c_s1;

  logic signed [PROD_W-1:0] as_product_s1;
  logic signed [PROD_W-1:0] ac_product_s1;
  logic signed [PROD_W-1:0] bs_product_s1;
  logic signed [PROD_W-1:0] bc_product_s1;

  logic signed [PROD_W-1:0] as_product_s2;
  logic signed [PROD_W-1:0] ac_product_s2;
  logic signed [PROD_W-1:0] bs_product_s2;
  logic signed [PROD_W-1:0] bc_product_s2;
  logic                     sat_s2;

  logic signed [QUOT_W-1:0] e_quot_s2;
  logic signed [QUOT_W-1:0] f_quot_s2;

  logic signed [QUOT_W-1:0] e_quot_s3;
  logic signed [QUOT_W-1:0] f_quot_s3;
  logic                     sat_s3;

  logic        [   E_W-1:0] e_clamp_s3;
  logic        [   F_W-1:0] f_clamp_s3;

  // pedestal subtraction and saturation
  assign s_diff_s0 = $signed(
      {1'b0, rx_column_raw_s0.s}
  ) - $signed(
      SUB_W'(bank_column_coef_s0.ped_s)
  );
  assign c_diff_s0 = $signed(
      {1'b0, rx_column_raw_s0.c}
  ) - $signed(
      SUB_W'(bank_column_coef_s0.ped_c)
  );
  assign sat_s0 = (rx_column_raw_s0.s == RAW_FULL_SCALE) || (rx_column_raw_s0.c == RAW_FULL_SCALE);

  always_ff @(posedge clk) begin
    if (pipe_column_load_s0) begin
      s_diff_s1 <= s_diff_s0;
      c_diff_s1 <= c_diff_s0;
      sat_s1    <= sat_s0;
      a_s_s1    <= bank_column_coef_s0.a_s;
      a_c_s1    <= bank_column_coef_s0.a_c;
      b_s_s1    <= bank_column_coef_s0.b_s;
      b_c_s1    <= bank_column_coef_s0.b_c;
    end
  end

  // products
  assign as_product_s1 = PROD_W'(s_diff_s1) * $signed(PROD_W'(a_s_s1));
  assign ac_product_s1 = PROD_W'(c_diff_s1) * $signed(PROD_W'(a_c_s1));
  assign bs_product_s1 = PROD_W'(s_diff_s1) * $signed(PROD_W'(b_s_s1));
  assign bc_product_s1 = PROD_W'(c_diff_s1) * $signed(PROD_W'(b_c_s1));

  always_ff @(posedge clk) begin
    if (pipe_column_load_s1) begin
      as_product_s2 <= as_product_s1;
      ac_product_s2 <= ac_product_s1;
      bs_product_s2 <= bs_product_s1;
      bc_product_s2 <= bc_product_s1;
      sat_s2        <= sat_s1;
    end
  end

  // difference, rounding half and floor by shift
  assign e_quot_s2 = QUOT_W'((SOLVE_W'(as_product_s2) - SOLVE_W'(ac_product_s2) + ROUND_HALF)
      >>> COEF_FRAC);
  assign f_quot_s2 = QUOT_W'((SOLVE_W'(bc_product_s2) - SOLVE_W'(bs_product_s2) + ROUND_HALF)
      >>> COEF_FRAC);

  always_ff @(posedge clk) begin
    if (pipe_column_load_s2) begin
      e_quot_s3 <= e_quot_s2;
      f_quot_s3 <= f_quot_s2;
      sat_s3    <= sat_s2;
    end
  end

  // clamp

  always_comb begin
    if (e_quot_s3 < 0) begin
      e_clamp_s3 = '0;
    end else if (e_quot_s3 > $signed(QUOT_W'({E_W{1'b1}}))) begin
      e_clamp_s3 = '1;
    end else begin
      e_clamp_s3 = e_quot_s3[E_W-1:0];
    end
  end

  always_comb begin
    if (f_quot_s3 < 0) begin
      f_clamp_s3 = '0;
    end else if (f_quot_s3 > $signed(QUOT_W'(e_clamp_s3))) begin
      f_clamp_s3 = e_clamp_s3;
    end else begin
      f_clamp_s3 = f_quot_s3[F_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_column_load_s3) begin
      column_hold_tower_s4.e   <= e_clamp_s3;
      column_hold_tower_s4.f   <= f_clamp_s3;
      column_hold_tower_s4.sat <= sat_s3;
    end
  end

endmodule
