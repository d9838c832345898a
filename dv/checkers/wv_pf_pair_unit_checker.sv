module wv_pf_pair_unit_checker
  import wv_pf_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   assoc_core_valid_r2,
    input logic    [      POS_W-1:0]              assoc_core_eta_r2,
    input logic    [      POS_W-1:0]              assoc_core_phi_r2,
    input logic    [      PT2_W-1:0]              assoc_core_pt2_r2,
    input logic                                   valid_r6,
    input logic                                   first_r6,
    input object_t [NUM_OBJECTS-1:0]              objects_r2,
    input logic    [NUM_OBJECTS-1:0]              object_valid_r3,
    input logic    [      DR2_W-1:0]              rmin2_r3,
    input logic    [      DR2_W-1:0]              r0_2_r3,
    input logic                                   link_pair_keep_r5,
    input logic    [NUM_OBJECTS-1:0][  DR2_W-1:0] pair_link_dr2_r3,
    input logic    [NUM_OBJECTS-1:0][ALPHA_W-1:0] core_final_alpha_r22
);

  logic   [NUM_OBJECTS-1:0][15:0] dr2_reference_r2;
  longint                         pt2_reference_r3;
  longint                         term_reference_r3 [NUM_OBJECTS];
  longint                         term_reference_r4 [NUM_OBJECTS];
  longint                         term_reference_r5 [NUM_OBJECTS];
  longint                         term_reference_r6 [NUM_OBJECTS];
  logic                           keep_reference_r6;
  longint                         sum_reference_r7  [NUM_OBJECTS];
  logic                           sum_loaded;

  function automatic int distance2(input int a, input int b);
    return (a - b) * (a - b);
  endfunction

  // distance of each object from the track of stage 2
  always_comb begin
    for (int object = 0; object < NUM_OBJECTS; object++) begin
      dr2_reference_r2[object] =
          16'(distance2(int'(assoc_core_eta_r2), 4 * int'(objects_r2[object].col) + 2) +
              distance2(int'(assoc_core_phi_r2), 4 * int'(objects_r2[object].row) + 2));
    end
  end

  // Each term is formed from the distance of stage 3 by the specification's formulas, with
  // INV(m) = round(2^16 / (2m + 1)) by division and the two guard bits as a factor of 4.
  always_comb begin
    for (int object = 0; object < NUM_OBJECTS; object++) begin
      int     dr2;
      int     exponent;
      int     mantissa;
      longint inverse;
      dr2 = int'(pair_link_dr2_r3[object]);
      exponent = 0;
      for (int position = 0; position < DR2_W; position++) begin
        if (dr2 >= (1 << position)) begin
          exponent = position;
        end
      end
      mantissa = (dr2 << 7) >> exponent;
      inverse = longint'(((1 << 17) + 2 * mantissa + 1) / (2 * (2 * mantissa + 1)));
      term_reference_r3[object] = 0;
      if (object_valid_r3[object] && dr2 >= 1 && dr2 >= int'(rmin2_r3) && dr2 <= int'(r0_2_r3))
      begin
        term_reference_r3[object] = (pt2_reference_r3 * inverse * 4) >> exponent;
      end
    end
  end

  // Every stage advances each cycle, so plain delay lines follow a track down the stages.
  always_ff @(posedge clk) begin
    pt2_reference_r3  <= longint'(assoc_core_pt2_r2);
    term_reference_r4 <= term_reference_r3;
    term_reference_r5 <= term_reference_r4;
    term_reference_r6 <= term_reference_r5;
    keep_reference_r6 <= link_pair_keep_r5;
  end

  // own sums, exact and loaded by the first track of a pass
  always_ff @(posedge clk) begin
    if (valid_r6) begin
      for (int object = 0; object < NUM_OBJECTS; object++) begin
        sum_reference_r7[object] <= (first_r6 ? 0 : sum_reference_r7[object]) +
            (keep_reference_r6 ? term_reference_r6[object] : 0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_loaded <= 1'b0;
    end else if (valid_r6 && first_r6) begin
      sum_loaded <= 1'b1;
    end
  end

  for (genvar object = 0; object < NUM_OBJECTS; object++) begin : g_object
    a_dr2 :
    assert property (@(posedge clk) disable iff (!rst_n)
        assoc_core_valid_r2 |=> 16'(pair_link_dr2_r3[object]) == $past(
        dr2_reference_r2[object]
    ))
    else $error("distance squared of object %0d differs from the reference", object);

    a_alpha :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_r6 && (first_r6 || sum_loaded) |=>
        longint'(core_final_alpha_r22[object]) == sum_reference_r7[object] >> ALPHA_GUARD_W)
    else
      $error(
          "PUPPI sum of object %0d is %0d, the reference %0d in units of 2^-10",
          object,
          core_final_alpha_r22[object],
          sum_reference_r7[object]
      );

    a_alpha_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        !valid_r6 |=> core_final_alpha_r22[object] === $past(
        core_final_alpha_r22[object]
    ))
    else $error("PUPPI sum of object %0d changes without a track", object);
  end

endmodule

// bound into the pass core, where the pair units' reset and stage valids are known
bind wv_pf_pass_core wv_pf_pair_unit_checker u_pair_unit_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .assoc_core_valid_r2 (assoc_core_valid_r2),
    .assoc_core_eta_r2   (assoc_core_eta_r2),
    .assoc_core_phi_r2   (assoc_core_phi_r2),
    .assoc_core_pt2_r2   (assoc_core_pt2_r2),
    .valid_r6            (valid_r6),
    .first_r6            (first_r6),
    .objects_r2          (objects_r2),
    .object_valid_r3     (object_valid_r3),
    .rmin2_r3            (rmin2_r3),
    .r0_2_r3             (r0_2_r3),
    .link_pair_keep_r5   (link_pair_keep_r5),
    .pair_link_dr2_r3    (pair_link_dr2_r3),
    .core_final_alpha_r22(core_final_alpha_r22)
);
