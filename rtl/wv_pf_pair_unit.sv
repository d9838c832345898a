module wv_pf_pair_unit
  import wv_pf_pkg::*;
(
    input  logic               clk,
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
  localparam int unsigned PT2_HALF_W = PT2_W / 2;
  localparam int unsigned PARTIAL_W = PT2_HALF_W + INV_W;
  localparam int unsigned PRODUCT_W = PT2_W + INV_W;
  localparam int unsigned TERM_W = PRODUCT_W + ALPHA_GUARD_W;
  localparam logic [1:0] CENTRE = 2'b10;

  logic [    DELTA_W-1:0] delta_eta_r2;
  logic [    DELTA_W-1:0] delta_phi_r2;
  logic [    DELTA_W-2:0] distance_eta_r2;
  logic [    DELTA_W-2:0] distance_phi_r2;
  logic [   SQUARE_W-1:0] square_eta_r2;
  logic [   SQUARE_W-1:0] square_phi_r2;

  logic                   window_r3;
  logic [      DR2_W-1:0] normalized_r3;
  logic [ EXPONENT_W-1:0] shift_r3;
  logic [ EXPONENT_W-1:0] exponent_r3;
  logic [      INV_W-1:0] table_r3;
  logic [      INV_W-1:0] inverse_r3;

  logic [ EXPONENT_W-1:0] exponent_r4;
  logic [      INV_W-1:0] inverse_r4;

  logic [  PARTIAL_W-1:0] partial_low_r5;
  logic [  PARTIAL_W-1:0] partial_high_r5;
  logic [ EXPONENT_W-1:0] exponent_r5;
  logic [  PRODUCT_W-1:0] product_r5;
  logic [     TERM_W-1:0] scaled_r5;

  logic [     TERM_W-1:0] term_r6;
  logic [ALPHA_SUM_W-1:0] sum_r6;

  logic [ALPHA_SUM_W-1:0] sum_r7;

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
    pair_link_dr2_r3 <= DR2_W'(square_eta_r2) + DR2_W'(square_phi_r2);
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
    exponent_r4 <= exponent_r3;
    inverse_r4  <= inverse_r3;
  end

  // The 20 x 8 product is split over the two halves of pT squared and summed in the next
  // stage, because the whole product with its carry chain does not fit in one cycle.
  always_ff @(posedge clk) begin
    partial_low_r5  <= PARTIAL_W'(core_pair_pt2_r4[PT2_HALF_W-1:0]) * PARTIAL_W'(inverse_r4);
    partial_high_r5 <= PARTIAL_W'(core_pair_pt2_r4[PT2_W-1:PT2_HALF_W]) * PARTIAL_W'(inverse_r4);
    exponent_r5     <= exponent_r4;
  end

  // term with two guard bits
  assign product_r5 = {partial_high_r5, PT2_HALF_W'(0)} + PRODUCT_W'(partial_low_r5);
  assign scaled_r5  = {product_r5, ALPHA_GUARD_W'(0)} >> exponent_r5;

  // The keep bit is clear for pile-up, fakes and every cycle without a track, so the term is
  // zero between tracks and the sum below needs no enable in series with its carry chain.
  always_ff @(posedge clk) begin
    term_r6 <= link_pair_keep_r5 ? scaled_r5 : '0;
  end

  // The first track of a pass loads the sum. The select sits behind the add so that the
  // widely loaded first bit is not in series with the carry chain either.
  assign sum_r6 = sum_r7 + ALPHA_SUM_W'(term_r6);

  always_ff @(posedge clk) begin
    sum_r7 <= core_pair_first_r6 ? ALPHA_SUM_W'(term_r6) : sum_r6;
  end

  assign pair_core_alpha_r7 = sum_r7[ALPHA_SUM_W-1:ALPHA_GUARD_W];

endmodule
