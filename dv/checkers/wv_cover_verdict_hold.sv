module wv_cover_verdict_hold
  import wv_pkg::*;
#(
    parameter int unsigned DEPTH = 11
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic   [   DEPTH-1:0]               valid_q,
    input logic   [   DEPTH-1:0][   ROW_W-1:0] row_q,
    input tower_t [   DEPTH-1:0][NUM_COLS-1:0] towers_q,
    input logic   [NUM_COLS-1:0]               column_keep
);

  logic energy_zeroed;
  logic saturation_zeroed;

  always_comb begin
    energy_zeroed = 1'b0;
    saturation_zeroed = 1'b0;
    for (int col = 0; col < NUM_COLS; col++) begin
      energy_zeroed |= !column_keep[col] && towers_q[DEPTH-1][col].e != '0;
      saturation_zeroed |= !column_keep[col] && towers_q[DEPTH-1][col].sat;
    end
  end

  // a failing lane that carried energy, as a seed of a jet does
  c_energy_zeroed_by_verdict :
  cover property (@(posedge clk) disable iff (!rst_n) valid_q[DEPTH-1] && energy_zeroed);

  c_saturation_zeroed_by_verdict :
  cover property (@(posedge clk) disable iff (!rst_n) valid_q[DEPTH-1] && saturation_zeroed);

  c_all_lanes_failing :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid_q[DEPTH-1] && row_q[DEPTH-1] == '0 && column_keep == '0);

endmodule

bind wv_verdict_hold wv_cover_verdict_hold #(
    .DEPTH(DEPTH)
) u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid_q    (valid_q),
    .row_q      (row_q),
    .towers_q   (towers_q),
    .column_keep(column_keep)
);
