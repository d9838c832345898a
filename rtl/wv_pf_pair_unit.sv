module wv_pf_pair_unit
  import wv_pf_pkg::*;
(
    input  logic               clk,
    input  logic               core_pair_valid_r2,
    input  logic               core_pair_valid_r3,
    input  logic               core_pair_valid_r4,
    input  logic               core_pair_valid_r5,
    input  logic               core_pair_valid_r6,
    input  logic               core_pair_first_r6,
    input  logic [  POS_W-1:0] core_pair_eta_r2,
    input  logic [  POS_W-1:0] core_pair_phi_r2,
    input  logic [  ROW_W-1:0] core_pair_row_r2,
    input  logic [  COL_W-1:0] core_pair_column_r2,
    input  logic               core_pair_object_valid_r3,
    input  logic [  DR2_W-1:0] core_pair_rmin2_r3,
    input  logic [  DR2_W-1:0] core_pair_r0_2_r3,
    input  logic [  DR2_W-1:0] core_pair_radius2_r3,
    input  logic [  PT2_W-1:0] core_pair_pt2_r4,
    input  logic               link_pair_keep_r5,
    output logic [  DR2_W-1:0] pair_link_dr2_r3,
    output logic               pair_link_candidate_r3,
    output logic [ALPHA_W-1:0] pair_core_alpha_r7
);

  localparam int unsigned EXPONENT_W = $clog2(DR2_W);
  localparam int unsigned SQUARE_W = 2 * (DELTA_W - 1);
  localparam int unsigned PRODUCT_W = PT2_W + INV_W;
  localparam logic [1:0] CENTRE = 2'b10;

  logic [   DELTA_W-1:0] delta_eta_r2;
  logic [   DELTA_W-1:0] delta_phi_r2;
  logic [   DELTA_W-2:0] distance_eta_r2;
  logic [   DELTA_W-2:0] distance_phi_r2;
  logic [  SQUARE_W-1:0] square_eta_r2;
  logic [  SQUARE_W-1:0] square_phi_r2;

  logic                  window_r3;
  logic [     DR2_W-1:0] normalized_r3;
  logic [EXPONENT_W-1:0] shift_r3;
  logic [EXPONENT_W-1:0] exponent_r3;
  logic [     INV_W-1:0] table_r3;
  logic [     INV_W-1:0] inverse_r3;

  logic [EXPONENT_W-1:0] exponent_r4;
  logic [     INV_W-1:0] inverse_r4;

  logic [ PRODUCT_W-1:0] product_r5;
  logic [EXPONENT_W-1:0] exponent_r5;

  logic [ PRODUCT_W-1:0] term_r6;

  // distance squared, object at the centre of its tower
  assign delta_eta_r2 = DELTA_W'(core_pair_eta_r2) - DELTA_W'({core_pair_column_r2, CENTRE});
  assign delta_phi_r2 = DELTA_W'(core_pair_phi_r2) - DELTA_W'({core_pair_row_r2, CENTRE});
  assign distance_eta_r2 = delta_eta_r2[DELTA_W-1] ? (DELTA_W - 1)'(-delta_eta_r2) :
      (DELTA_W - 1)'(delta_eta_r2);
  assign distance_phi_r2 = delta_phi_r2[DELTA_W-1] ? (DELTA_W - 1)'(-delta_phi_r2) :
      (DELTA_W - 1)'(delta_phi_r2);
  assign square_eta_r2 = SQUARE_W'(distance_eta_r2) * SQUARE_W'(distance_eta_r2);
  assign square_phi_r2 = SQUARE_W'(distance_phi_r2) * SQUARE_W'(distance_phi_r2);

  always_ff @(posedge clk) begin
    if (core_pair_valid_r2) begin
      pair_link_dr2_r3 <= DR2_W'(square_eta_r2) + DR2_W'(square_phi_r2);
    end
  end

  // link candidate and PUPPI window
  assign pair_link_candidate_r3 = core_pair_object_valid_r3 &&
      pair_link_dr2_r3 <= core_pair_radius2_r3;
  assign window_r3 = core_pair_object_valid_r3 && pair_link_dr2_r3 != '0 &&
      pair_link_dr2_r3 >= core_pair_rmin2_r3 && pair_link_dr2_r3 <= core_pair_r0_2_r3;

  // leading one to the top bit, in steps of 8, 4, 2 and 1
  always_comb begin
    normalized_r3 = pair_link_dr2_r3;
    shift_r3 = '0;
    for (int step = EXPONENT_W - 1; step >= 0; step--) begin
      if ((normalized_r3 >> (DR2_W - (1 << step))) == '0) begin
        normalized_r3  = normalized_r3 << (1 << step);
        shift_r3[step] = 1'b1;
      end
    end
  end

  assign exponent_r3 = EXPONENT_W'(DR2_W - 1) - shift_r3;

  // table, held at zero outside the window
  wv_pf_inverse_table u_inverse_table (
      .index  (normalized_r3[DR2_W-2-:INV_INDEX_W]),
      .inverse(table_r3)
  );

  assign inverse_r3 = window_r3 ? table_r3 : '0;

  always_ff @(posedge clk) begin
    if (core_pair_valid_r3) begin
      exponent_r4 <= exponent_r3;
      inverse_r4  <= inverse_r3;
    end
  end

  // product

  always_ff @(posedge clk) begin
    if (core_pair_valid_r4) begin
      product_r5  <= PRODUCT_W'(core_pair_pt2_r4) * PRODUCT_W'(inverse_r4);
      exponent_r5 <= exponent_r4;
    end
  end

  // The shift has a stage of its own because it fits neither behind the product nor in front
  // of the accumulator's add. Pile-up and fakes are dropped here.
  always_ff @(posedge clk) begin
    if (core_pair_valid_r5) begin
      term_r6 <= link_pair_keep_r5 ? product_r5 >> exponent_r5 : '0;
    end
  end

  // accumulator, loaded by the first track of a pass
  always_ff @(posedge clk) begin
    if (core_pair_valid_r6) begin
      pair_core_alpha_r7 <= (core_pair_first_r6 ? '0 : pair_core_alpha_r7) + ALPHA_W'(term_r6);
    end
  end

endmodule
