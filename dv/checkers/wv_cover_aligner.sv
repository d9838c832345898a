module wv_cover_aligner
  import wv_pkg::*;
#(
    parameter int unsigned DEPTH  = 9,
    parameter int unsigned FILL_W = $clog2(DEPTH) + 1,
    parameter int unsigned GAP_W  = ROW_W
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             last_row_s2,
    input logic                             run_s2,
    input logic                             realign_s2,
    input logic [NUM_LANES-1:0]             stay_s2,
    input logic [NUM_LANES-1:0]             slip_s2,
    input logic [NUM_LANES-1:0]             early_s2,
    input logic [NUM_LANES-1:0]             accept_s2,
    input logic [NUM_LANES-1:0]             refuse_s2,
    input logic [NUM_LANES-1:0]             wait_s2,
    input logic [NUM_LANES-1:0]             recent_s2,
    input logic [NUM_LANES-1:0]             run_full_s2,
    input logic                             any_held_s2,
    input logic [NUM_LANES-1:0][FILL_W-1:0] lane_align_fill_s2,
    input logic [    GAP_W-1:0]             stretch_s2,
    input logic                             skip_s2,
    input logic                             skip_counting_s2,
    input logic                             restart_s2,
    input logic                             vote_adopt_s2
);

  // each lane at each skew, read at the decision of every tick it stays in sync
  covergroup cg_rx_lane_skew with function sample (int unsigned lane, int unsigned skew);
    cp_lane: coverpoint lane {bins lane[] = {[0 : NUM_LANES - 1]};}
    cp_skew: coverpoint skew {bins skew[] = {[0 : DEPTH - 1]};}
    x_lane_skew: cross cp_lane, cp_skew;
  endgroup

  cg_rx_lane_skew lane_skew_cover = new();

  always @(posedge clk) begin
    if (rst_n && last_row_s2) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (stay_s2[lane] && lane_align_fill_s2[lane] != '0) begin
          lane_skew_cover.sample(lane, int'(lane_align_fill_s2[lane]) - 1);
        end
      end
    end
  end

  // decisions of a tick
  c_slip :
  cover property (@(posedge clk) disable iff (!rst_n) last_row_s2 && |slip_s2);

  c_early_lane_joins :
  cover property (@(posedge clk) disable iff (!rst_n) last_row_s2 && |early_s2);

  c_late_lane_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) last_row_s2 && |accept_s2);

  c_two_late_lanes_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) last_row_s2 && $countones(accept_s2) >= 2);

  c_late_lane_ends_count :
  cover property (@(posedge clk) disable iff (!rst_n)
      last_row_s2 && |accept_s2 && skip_counting_s2);

  c_late_lane_back_at_once :
  cover property (@(posedge clk) disable iff (!rst_n)
      last_row_s2 && |(accept_s2 & recent_s2 & ~run_full_s2));

  c_late_lane_back_by_run :
  cover property (@(posedge clk) disable iff (!rst_n) last_row_s2 && |(accept_s2 & ~recent_s2));

  c_late_lane_waits :
  cover property (@(posedge clk) disable iff (!rst_n) last_row_s2 && any_held_s2 && |wait_s2);

  c_lane_refused :
  cover property (@(posedge clk) disable iff (!rst_n) last_row_s2 && any_held_s2 && |refuse_s2);

  c_no_held_lane_joins :
  cover property (@(posedge clk) disable iff (!rst_n)
      last_row_s2 && !any_held_s2 && !restart_s2 && |(early_s2 | accept_s2));

  c_no_held_stretch :
  cover property (@(posedge clk) disable iff (!rst_n)
      last_row_s2 && !any_held_s2 && !restart_s2 && stretch_s2 != '0);

  c_stretch :
  cover property (@(posedge clk) disable iff (!rst_n) last_row_s2 && stretch_s2 != '0);

  c_stretch_longest :
  cover property (@(posedge clk) disable iff (!rst_n)
      last_row_s2 && stretch_s2 == GAP_W'(DEPTH - 1));

  c_skip :
  cover property (@(posedge clk) disable iff (!rst_n) last_row_s2 && skip_s2);

  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) last_row_s2 && restart_s2);

  c_tick_adopted :
  cover property (@(posedge clk) disable iff (!rst_n) last_row_s2 && vote_adopt_s2);

  c_realign_in_run :
  cover property (@(posedge clk) disable iff (!rst_n) run_s2 && realign_s2);

endmodule

bind wv_aligner wv_cover_aligner #(
    .DEPTH (DEPTH),
    .FILL_W(FILL_W),
    .GAP_W (GAP_W)
) u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .last_row_s2       (last_row_s2),
    .run_s2            (run_s2),
    .realign_s2        (realign_s2),
    .stay_s2           (stay_s2),
    .slip_s2           (slip_s2),
    .early_s2          (early_s2),
    .accept_s2         (accept_s2),
    .refuse_s2         (refuse_s2),
    .wait_s2           (late_s2 & ~accept_s2 & ~refuse_s2),
    .recent_s2         (recent_s2),
    .run_full_s2       (run_full_s2),
    .any_held_s2       (any_held_s2),
    .lane_align_fill_s2(lane_align_fill_s2),
    .stretch_s2        (stretch_s2),
    .skip_s2           (skip_s2),
    .skip_counting_s2  (skip_count_s2 != '0),
    .restart_s2        (restart_s2),
    .vote_adopt_s2     (vote_adopt_s2)
);
