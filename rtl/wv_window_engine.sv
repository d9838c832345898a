module wv_window_engine
  import wv_pkg::*;
#(
    parameter bit EG_EN = 1'b1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  tower_row_t              hold_engine_row,
    output window_row_t             engine_cand_windows,
    output logic                    engine_framer_valid,
    output logic        [ROW_W-1:0] engine_framer_row,
    output logic        [ ET_W-1:0] engine_framer_e_sum,
    output logic        [ ET_W-1:0] engine_framer_f_sum
);

  localparam int unsigned H3_W = E_W + 2;
  localparam int unsigned H5_W = E_W + 3;
  localparam int unsigned NUM_CORE_COLS = CORE_LAST - CORE_FIRST + 1;
  localparam int unsigned ROW_SUM_W = E_W + $clog2(NUM_CORE_COLS);
  localparam int unsigned J_SPLIT = J_W / 2;

  logic                      row_valid_s0;
  logic    [      ROW_W-1:0] row_index_s0;
  tower_t  [   NUM_COLS-1:0] towers_s0;

  logic                      windows_valid_s1;
  logic    [      ROW_W-1:0] windows_row_s1;
  window_t [NUM_CENTRES-1:0] windows_s1;

  logic    [  ROW_SUM_W-1:0] e_core_sum_s0;
  logic    [  ROW_SUM_W-1:0] f_core_sum_s0;
  logic    [  ROW_SUM_W-1:0] e_core_sum_s1;
  logic    [  ROW_SUM_W-1:0] f_core_sum_s1;
  logic                      core_sum_valid_s1;
  logic    [      ROW_W-1:0] core_sum_row_s1;

  // Adds one row of a 5-wide sum to a partial sum. The operands are reduced in carry-save form
  // and the upper half of the final add is formed for both carries, because a ripple over the
  // whole width after the tower mask misses the clock at synthesis.
  function automatic logic [J_W-1:0] add_row(
      input logic [J_W-1:0] part, input logic [E_W-1:0] left, input logic [E_W-1:0] right,
      input logic [E_W-1:0] middle_sum, input logic [E_W-1:0] middle_carry);
    logic [J_W-1:0] sum1, carry1, sum2, carry2, sum3, carry3;
    logic [J_SPLIT:0] low;
    logic [J_W-J_SPLIT-1:0] high0, high1;

    sum1 = part ^ J_W'(left) ^ J_W'(right);
    carry1 = ((part & J_W'(left)) | (part & J_W'(right)) | (J_W'(left) & J_W'(right))) << 1;
    sum2 = sum1 ^ carry1 ^ J_W'(middle_sum);
    carry2 = ((sum1 & carry1) | (sum1 & J_W'(middle_sum)) | (carry1 & J_W'(middle_sum))) << 1;
    sum3 = sum2 ^ carry2 ^ J_W'({middle_carry, 1'b0});
    carry3 = ((sum2 & carry2) | (sum2 & J_W'({middle_carry, 1'b0})) |
              (carry2 & J_W'({middle_carry, 1'b0}))) << 1;

    low = (J_SPLIT + 1)'(sum3[J_SPLIT-1:0]) + (J_SPLIT + 1)'(carry3[J_SPLIT-1:0]);
    high0 = sum3[J_W-1:J_SPLIT] + carry3[J_W-1:J_SPLIT];
    high1 = sum3[J_W-1:J_SPLIT] + carry3[J_W-1:J_SPLIT] + 1'b1;
    return {low[J_SPLIT] ? high1 : high0, low[J_SPLIT-1:0]};
  endfunction

  assign row_valid_s0 = hold_engine_row.valid;
  assign row_index_s0 = hold_engine_row.row;
  assign towers_s0    = hold_engine_row.towers;

  // one chain of partial sums per centre column
  for (genvar i = 0; i < NUM_CENTRES; i++) begin : g_centre
    localparam int unsigned C = i + CENTRE_FIRST;

    logic [ E_W-1:0] e3_sum_s0;
    logic [ E_W-1:0] e3_carry_s0;
    logic [H5_W-1:0] e5_s0;
    logic            sat3_s0;
    logic            sat5_s0;

    logic [H5_W-1:0] jet_part1_s1;
    logic [  H5_W:0] jet_part2_s1;
    logic [  H5_W:0] jet_part3_s1;
    logic [ J_W-1:0] jet_part4_s1;
    logic [ J_W-1:0] jet_sum_s1;
    logic [     3:0] jet_sat_part_s1;
    logic            jet_sat_s1;

    // three middle towers in carry-save form, shared by the 3-wide and 5-wide sums
    assign e3_sum_s0 = towers_s0[C-1].e ^ towers_s0[C].e ^ towers_s0[C+1].e;
    assign e3_carry_s0 = (towers_s0[C-1].e & towers_s0[C].e) |
                         (towers_s0[C-1].e & towers_s0[C+1].e) |
                         (towers_s0[C].e & towers_s0[C+1].e);
    assign e5_s0 = H5_W'(towers_s0[C-2].e) + H5_W'(towers_s0[C+2].e) + H5_W'(e3_sum_s0) +
        H5_W'({e3_carry_s0, 1'b0});
    assign sat3_s0 = towers_s0[C-1].sat | towers_s0[C].sat | towers_s0[C+1].sat;
    assign sat5_s0 = sat3_s0 | towers_s0[C-2].sat | towers_s0[C+2].sat;

    // jet chain, the last add completes the window of centre row-2
    always_ff @(posedge clk) begin
      if (row_valid_s0) begin
        jet_part1_s1 <= e5_s0;
        jet_part2_s1 <= (H5_W + 1)'(add_row(
            J_W'(jet_part1_s1), towers_s0[C-2].e, towers_s0[C+2].e, e3_sum_s0, e3_carry_s0
        ));
        jet_part3_s1 <= (H5_W + 1)'(add_row(
            J_W'(jet_part2_s1), towers_s0[C-2].e, towers_s0[C+2].e, e3_sum_s0, e3_carry_s0
        ));
        jet_part4_s1 <= add_row(
            J_W'(jet_part3_s1), towers_s0[C-2].e, towers_s0[C+2].e, e3_sum_s0, e3_carry_s0
        );
        jet_sum_s1 <= add_row(
            jet_part4_s1, towers_s0[C-2].e, towers_s0[C+2].e, e3_sum_s0, e3_carry_s0
        );
        jet_sat_part_s1 <= {jet_sat_part_s1[2:0] | {3{sat5_s0}}, sat5_s0};
        jet_sat_s1 <= jet_sat_part_s1[3] | sat5_s0;
      end
    end

    assign windows_s1[i].j = jet_sum_s1;
    assign windows_s1[i].j_sat = jet_sat_s1;

    if (EG_EN) begin : g_eg
      logic [ E_W-1:0] f3_sum_s0;
      logic [ E_W-1:0] f3_carry_s0;
      logic [H3_W-1:0] eg_part1_s1;
      logic [  H3_W:0] eg_part2_s1;
      logic [ G_W-1:0] eg_sum_s1;
      logic [ G_W-1:0] eg_sum_s2;
      logic [H3_W-1:0] f3_part1_s1;
      logic [  H3_W:0] f3_part2_s1;
      logic [ G_W-1:0] f3_total_s1;
      logic [ G_W-1:0] f3_total_s2;
      logic [     1:0] eg_sat_part_s1;
      logic            eg_sat_s1;
      logic            eg_sat_s2;

      assign f3_sum_s0 = towers_s0[C-1].f ^ towers_s0[C].f ^ towers_s0[C+1].f;
      assign f3_carry_s0 = (towers_s0[C-1].f & towers_s0[C].f) |
                           (towers_s0[C-1].f & towers_s0[C+1].f) |
                           (towers_s0[C].f & towers_s0[C+1].f);

      // 3-row windows complete one row before the jets, so the result waits one row to line up
      always_ff @(posedge clk) begin
        if (row_valid_s0) begin
          eg_part1_s1 <= H3_W'(e3_sum_s0) + H3_W'({e3_carry_s0, 1'b0});
          eg_part2_s1 <= (H3_W + 1)'(eg_part1_s1) + (H3_W + 1)'(e3_sum_s0) +
              (H3_W + 1)'({e3_carry_s0, 1'b0});
          eg_sum_s1 <= G_W'(eg_part2_s1) + G_W'(e3_sum_s0) + G_W'({e3_carry_s0, 1'b0});
          eg_sum_s2 <= eg_sum_s1;

          f3_part1_s1 <= H3_W'(f3_sum_s0) + H3_W'({f3_carry_s0, 1'b0});
          f3_part2_s1 <= (H3_W + 1)'(f3_part1_s1) + (H3_W + 1)'(f3_sum_s0) +
              (H3_W + 1)'({f3_carry_s0, 1'b0});
          f3_total_s1 <= G_W'(f3_part2_s1) + G_W'(f3_sum_s0) + G_W'({f3_carry_s0, 1'b0});
          f3_total_s2 <= f3_total_s1;

          eg_sat_part_s1 <= {eg_sat_part_s1[0] | sat3_s0, sat3_s0};
          eg_sat_s1 <= eg_sat_part_s1[1] | sat3_s0;
          eg_sat_s2 <= eg_sat_s1;
        end
      end

      assign windows_s1[i].g = eg_sum_s2;
      assign windows_s1[i].f3 = f3_total_s2;
      assign windows_s1[i].g_sat = eg_sat_s2;
    end else begin : g_no_eg
      assign windows_s1[i].g = '0;
      assign windows_s1[i].f3 = '0;
      assign windows_s1[i].g_sat = 1'b0;
    end
  end

  // window row valid from centre 2, once five rows are in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      windows_valid_s1 <= 1'b0;
    end else begin
      windows_valid_s1 <= row_valid_s0 && (row_index_s0 >= ROW_W'(CENTRE_FIRST + 2));
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_s0) begin
      windows_row_s1 <= row_index_s0 - ROW_W'(2);
    end
  end

  assign engine_cand_windows.valid   = windows_valid_s1;
  assign engine_cand_windows.row     = windows_row_s1;
  assign engine_cand_windows.windows = windows_s1;

  // core tower sums of the row
  always_comb begin
    e_core_sum_s0 = '0;
    f_core_sum_s0 = '0;
    for (int c = CORE_FIRST; c <= CORE_LAST; c++) begin
      e_core_sum_s0 = e_core_sum_s0 + ROW_SUM_W'(towers_s0[c].e);
      f_core_sum_s0 = f_core_sum_s0 + ROW_SUM_W'(towers_s0[c].f);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_sum_valid_s1 <= 1'b0;
    end else begin
      core_sum_valid_s1 <= row_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_s0) begin
      core_sum_row_s1 <= row_index_s0;
      e_core_sum_s1   <= e_core_sum_s0;
      f_core_sum_s1   <= f_core_sum_s0;
    end
  end

  assign engine_framer_valid = core_sum_valid_s1;
  assign engine_framer_row   = core_sum_row_s1;
  assign engine_framer_e_sum = ET_W'(e_core_sum_s1);
  assign engine_framer_f_sum = ET_W'(f_core_sum_s1);

endmodule
