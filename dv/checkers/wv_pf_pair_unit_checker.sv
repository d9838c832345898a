module wv_pf_pair_unit_checker
  import wv_pf_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   assoc_core_valid_r2,
    input logic    [      POS_W-1:0]              assoc_core_eta_r2,
    input logic    [      POS_W-1:0]              assoc_core_phi_r2,
    input logic    [      PT2_W-1:0]              pt2_r4,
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

  // a pair's table value and shift are formed in stage 3, pT squared is taken in stage 4 and
  // the keep bit in stage 5, and the sum shows the term in stage 7
  localparam int unsigned TABLE_DELAY = 4;
  localparam int unsigned PT2_DELAY = 3;
  localparam int unsigned KEEP_DELAY = 2;

  logic        [NUM_OBJECTS-1:0][15:0] dr2_reference_r2;
  logic        [NUM_OBJECTS-1:0]       window_reference_r3;
  logic        [NUM_OBJECTS-1:0][ 7:0] exponent_reference_r3;
  logic        [NUM_OBJECTS-1:0][15:0] inverse_reference_r3;

  int unsigned                         settled_cycles;
  logic                                settled;

  function automatic int distance2(input int a, input int b);
    return (a - b) * (a - b);
  endfunction

  function automatic longint term(input logic window, input logic keep, input longint pt2,
                                  input longint inverse, input int exponent);
    return window && keep ? (pt2 * inverse) >> exponent : 0;
  endfunction

  // distance, window, leading one and INV(m) = round(2^16 / (2m + 1)) from the specification
  always_comb begin
    for (int object = 0; object < NUM_OBJECTS; object++) begin
      int dr2;
      int mantissa;
      dr2_reference_r2[object] =
          16'(distance2(int'(assoc_core_eta_r2), 4 * int'(objects_r2[object].col) + 2) +
              distance2(int'(assoc_core_phi_r2), 4 * int'(objects_r2[object].row) + 2));

      dr2 = int'(pair_link_dr2_r3[object]);
      window_reference_r3[object] = object_valid_r3[object] && dr2 >= 1 &&
          dr2 >= int'(rmin2_r3) && dr2 <= int'(r0_2_r3);
      exponent_reference_r3[object] = '0;
      for (int position = 0; position < DR2_W; position++) begin
        if (dr2 >= (1 << position)) begin
          exponent_reference_r3[object] = 8'(position);
        end
      end
      mantissa = (dr2 << 7) >> exponent_reference_r3[object];
      inverse_reference_r3[object] = 16'(((1 << 17) + 2 * mantissa + 1) / (2 * (2 * mantissa + 1)));
    end
  end

  // $past reaches back before reset for the first cycles after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_cycles <= 0;
    end else if (settled_cycles <= TABLE_DELAY) begin
      settled_cycles <= settled_cycles + 1;
    end
  end

  assign settled = settled_cycles > TABLE_DELAY;

  for (genvar object = 0; object < NUM_OBJECTS; object++) begin : g_object
    a_dr2 :
    assert property (@(posedge clk) disable iff (!rst_n)
        assoc_core_valid_r2 |=> 16'(pair_link_dr2_r3[object]) == $past(
        dr2_reference_r2[object]
    ))
    else $error("distance squared of object %0d differs from the reference", object);

    a_alpha :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && valid_r6 |=> longint'(core_final_alpha_r22[object]) ==
        ($past(
        first_r6
    ) ? 0 : longint'($past(
        core_final_alpha_r22[object]
    ))) + term(
        $past(
            window_reference_r3[object], TABLE_DELAY
        ),
        $past(
            link_pair_keep_r5, KEEP_DELAY
        ),
        longint'($past(
            pt2_r4, PT2_DELAY
        )),
        longint'($past(
            inverse_reference_r3[object], TABLE_DELAY
        )),
        $past(
            exponent_reference_r3[object], TABLE_DELAY)
    ))
    else $error("PUPPI sum of object %0d differs from the reference", object);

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
    .pt2_r4              (pt2_r4),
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
