module wv_cover_local_max
  import wv_pkg::*;
#(
    parameter int unsigned WIDTH = J_W
) (
    input logic                                     clk,
    input logic                                     cand_max_next_valid_s1,
    input logic [       NUM_CENTRES-1:0][WIDTH-1:0] cand_max_next_s1,
    input logic [       NUM_CENTRES-1:0][WIDTH-1:0] cand_max_this_s2,
    input logic [CORE_LAST-CORE_FIRST:0]            cand_max_peak_s2
);

  logic peak_with_equal_later;
  logic equal_pair_in_row;
  logic equal_pair_in_column;

  // peak i-1 is centre i, whose later neighbours are right and the three below
  always_comb begin
    peak_with_equal_later = 1'b0;
    equal_pair_in_row = 1'b0;
    equal_pair_in_column = 1'b0;
    for (int i = 1; i < NUM_CENTRES - 1; i++) begin
      peak_with_equal_later |= cand_max_peak_s2[i-1] && cand_max_this_s2[i] != '0 &&
          (cand_max_this_s2[i] == cand_max_this_s2[i+1] ||
           cand_max_this_s2[i] == cand_max_next_s1[i-1] ||
           cand_max_this_s2[i] == cand_max_next_s1[i] ||
           cand_max_this_s2[i] == cand_max_next_s1[i+1]);
      equal_pair_in_row |= cand_max_this_s2[i] != '0 &&
          cand_max_this_s2[i] == cand_max_this_s2[i+1];
      equal_pair_in_column |= cand_max_this_s2[i] != '0 &&
          cand_max_this_s2[i] == cand_max_next_s1[i];
    end
  end

  // plateaus and the asymmetric tie rule
  c_peak_with_equal_later_neighbour :
  cover property (@(posedge clk) cand_max_next_valid_s1 && peak_with_equal_later);

  c_equal_pair_in_row :
  cover property (@(posedge clk) cand_max_next_valid_s1 && equal_pair_in_row);

  c_equal_pair_in_column :
  cover property (@(posedge clk) cand_max_next_valid_s1 && equal_pair_in_column);

  c_two_peaks_in_row :
  cover property (@(posedge clk) cand_max_next_valid_s1 && $countones(cand_max_peak_s2) >= 2);

endmodule

bind wv_local_max wv_cover_local_max #(
    .WIDTH(WIDTH)
) u_cover (
    .clk                   (clk),
    .cand_max_next_valid_s1(cand_max_next_valid_s1),
    .cand_max_next_s1      (cand_max_next_s1),
    .cand_max_this_s2      (cand_max_this_s2),
    .cand_max_peak_s2      (cand_max_peak_s2)
);
