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
  localparam int unsigned SUB_SLICES = 2;
  localparam int unsigned COEF_SLICES = 2;
  localparam int unsigned SUB_SLICE_W = SUB_W / SUB_SLICES;
  localparam int unsigned COEF_SLICE_W = COEF_W / COEF_SLICES;
  localparam int unsigned NUM_PARTS = SUB_SLICES * COEF_SLICES;
  localparam int unsigned PART_W = SUB_SLICE_W + COEF_SLICE_W + 2;

  logic signed [    SUB_W-1:0]             s_diff_s0;
  logic signed [    SUB_W-1:0]             c_diff_s0;
  logic                                    sat_s0;

  logic signed [    SUB_W-1:0]             s_diff_s1;
  logic signed [    SUB_W-1:0]             c_diff_s1;
  logic                                    sat_s1;
  logic        [   COEF_W-1:0]             a_s_s1;
  logic        [   COEF_W-1:0]             a_c_s1;
  logic        [   COEF_W-1:0]             b_s_s1;
  logic        [   COEF_W-1:0]             b_c_s1;

  logic        [NUM_PARTS-1:0][PART_W-1:0] e_part_s1;
  logic        [NUM_PARTS-1:0][PART_W-1:0] f_part_s1;

  logic        [NUM_PARTS-1:0][PART_W-1:0] e_part_s2;
  logic        [NUM_PARTS-1:0][PART_W-1:0] f_part_s2;
  logic                                    sat_s2;

  logic signed [   QUOT_W-1:0]             e_quot_s2;
  logic signed [   QUOT_W-1:0]             f_quot_s2;

  logic signed [   QUOT_W-1:0]             e_quot_s3;
  logic signed [   QUOT_W-1:0]             f_quot_s3;
  logic                                    sat_s3;

  logic        [      E_W-1:0]             e_clamp_s3;
  logic        [      F_W-1:0]             f_clamp_s3;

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

  // each product is cut into slices of the difference and of the coefficient, and the slice
  // products are subtracted pairwise, because a full product is too long a carry chain
  function automatic logic signed [PART_W-1:0] sub_slice(input logic signed [SUB_W-1:0] value,
                                                         input int unsigned index);
    logic [SUB_SLICE_W-1:0] bits;
    bits = SUB_SLICE_W'(value >> (index * SUB_SLICE_W));
    if (index == SUB_SLICES - 1) begin
      return PART_W'($signed(bits));
    end
    return PART_W'(bits);
  endfunction

  function automatic logic signed [PART_W-1:0] coef_slice(input logic [COEF_W-1:0] value,
                                                          input int unsigned index);
    return PART_W'(COEF_SLICE_W'(value >> (index * COEF_SLICE_W)));
  endfunction

  always_comb begin
    for (int q = 0; q < SUB_SLICES; q++) begin
      for (int r = 0; r < COEF_SLICES; r++) begin
        e_part_s1[q*COEF_SLICES+r] = sub_slice(s_diff_s1, q) * coef_slice(a_s_s1, r) -
            sub_slice(c_diff_s1, q) * coef_slice(a_c_s1, r);
        f_part_s1[q*COEF_SLICES+r] = sub_slice(c_diff_s1, q) * coef_slice(b_c_s1, r) -
            sub_slice(s_diff_s1, q) * coef_slice(b_s_s1, r);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_column_load_s1) begin
      e_part_s2 <= e_part_s1;
      f_part_s2 <= f_part_s1;
      sat_s2    <= sat_s1;
    end
  end

  // slices joined, rounding half and floor by shift
  always_comb begin
    logic signed [SOLVE_W-1:0] e_sum;
    logic signed [SOLVE_W-1:0] f_sum;
    e_sum = ROUND_HALF;
    f_sum = ROUND_HALF;
    for (int q = 0; q < SUB_SLICES; q++) begin
      for (int r = 0; r < COEF_SLICES; r++) begin
        e_sum = e_sum + (SOLVE_W'($signed(e_part_s2[q*COEF_SLICES+r])) <<<
                         (q * SUB_SLICE_W + r * COEF_SLICE_W));
        f_sum = f_sum + (SOLVE_W'($signed(f_part_s2[q*COEF_SLICES+r])) <<<
                         (q * SUB_SLICE_W + r * COEF_SLICE_W));
      end
    end
    e_quot_s2 = QUOT_W'(e_sum >>> COEF_FRAC);
    f_quot_s2 = QUOT_W'(f_sum >>> COEF_FRAC);
  end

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
