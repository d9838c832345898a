module wv_local_max
  import wv_pkg::*;
#(
    parameter int unsigned WIDTH = J_W
) (
    input  logic                                     clk,
    input  logic                                     cand_max_next_valid_s1,
    input  logic [       NUM_CENTRES-1:0][WIDTH-1:0] cand_max_next_s1,
    input  logic [       NUM_CENTRES-1:0][WIDTH-1:0] cand_max_this_s2,
    output logic [CORE_LAST-CORE_FIRST:0]            cand_max_peak_s2
);

  localparam int unsigned LAST = NUM_CENTRES - 1;

  logic [LAST-1:0] horiz_ge_s1;
  logic [LAST-1:0] horiz_ge_s2;

  logic [LAST-1:0] down_left_ge_s1;
  logic [LAST-1:1] down_same_ge_s1;
  logic [LAST-1:0] down_right_ge_s1;

  logic [LAST-1:1] up_left_ge_s2;
  logic [LAST-1:1] up_same_ge_s2;
  logic [LAST-2:0] up_right_ge_s2;

  // horizontal pairs of the arriving row, used when it moves up
  always_comb begin
    for (int i = 0; i < LAST; i++) begin
      horiz_ge_s1[i] = cand_max_next_s1[i] >= cand_max_next_s1[i+1];
    end
  end

  // vertical pairs between this row (upper) and the next row (lower)
  always_comb begin
    for (int i = 0; i < LAST; i++) begin
      down_left_ge_s1[i]  = cand_max_this_s2[i+1] >= cand_max_next_s1[i];
      down_right_ge_s1[i] = cand_max_this_s2[i] >= cand_max_next_s1[i+1];
    end
    for (int i = 1; i < LAST; i++) begin
      down_same_ge_s1[i] = cand_max_this_s2[i] >= cand_max_next_s1[i];
    end
  end

  // each compare is kept for the next row, where it is an earlier neighbour
  always_ff @(posedge clk) begin
    if (cand_max_next_valid_s1) begin
      horiz_ge_s2    <= horiz_ge_s1;
      up_left_ge_s2  <= down_left_ge_s1[LAST-1:1];
      up_same_ge_s2  <= down_same_ge_s1;
      up_right_ge_s2 <= down_right_ge_s1[LAST-2:0];
    end
  end

  // strictly above earlier neighbours, at least equal to later ones
  always_comb begin
    for (int i = 1; i < LAST; i++) begin
      cand_max_peak_s2[i-1] = !horiz_ge_s2[i-1] && horiz_ge_s2[i] &&
          !up_right_ge_s2[i-1] && !up_same_ge_s2[i] && !up_left_ge_s2[i] &&
          down_left_ge_s1[i-1] && down_same_ge_s1[i] && down_right_ge_s1[i];
    end
  end

endmodule
