// the lane unit with its word-0 outputs read the way the aligner reads them
// The aligner asks a lane to join only after a good frame has ended on it since reset (the
// start-up set, the ready lanes and the lanes in sync all come from one), and it joins the lane
// one cycle after the age check. The request and row 0 are left free to cover every such join.
module wv_lane_rx_env
  import wv_pkg::*;
#(
    parameter  int unsigned DEPTH = 9,
    parameter  int unsigned AGE_W = 4,
    parameter  int unsigned END_W = 6,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rx_valid,
    input logic [    DATA_W-1:0] rx_data,
    input logic [SIDEBAND_W-1:0] rx_sideband,

    output logic              lane_align_frame_good_s2,
    output logic              lane_align_break_s2,
    output logic [TICK_W-1:0] lane_align_head_tick_s2,
    output logic [TICK_W-1:0] lane_align_end_tick_s2,
    output logic [ END_W-1:0] lane_align_end_age_s2,
    output logic              lane_align_run_full_s2,

    input  logic             align_lane_read_s2,
    input  logic [ROW_W-1:0] align_lane_row_s2,
    input  logic             align_env_request_s2,
    input  logic             align_env_first_row_s2,
    output logic             env_align_join_ready_s2,

    output lane_word_t              lane_out_word_s2,
    output logic                    lane_align_word_bad_s2,
    output logic                    lane_align_word_fail_s2,
    output logic                    lane_align_lap_fail_s2,
    output logic       [TICK_W-1:0] lane_align_tick_s2,
    output logic                    lane_align_id_bad_s2,
    output logic                    lane_align_crc_bad_s2,
    output logic       [ PTR_W-1:0] lane_align_fill_s2,

    output logic             lane_fifo_push_s1,
    output logic [PTR_W-1:0] lane_fifo_waddr_s1,
    output logic [PTR_W-1:0] lane_fifo_raddr_s2
);

  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(DEPTH - 1);

  logic             lane_env_zero_s1;
  logic [AGE_W-1:0] lane_env_zero_age_s2;
  logic             env_good_seen_s2;
  logic             env_age_ok_s2;
  logic             env_lane_join_s2;

  // good frame since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_good_seen_s2 <= 1'b0;
    end else if (lane_align_frame_good_s2) begin
      env_good_seen_s2 <= 1'b1;
    end
  end

  // join a cycle after the age check
  assign env_age_ok_s2 = lane_env_zero_s1 || (lane_env_zero_age_s2 < AGE_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_align_join_ready_s2 <= 1'b0;
    end else begin
      env_align_join_ready_s2 <= align_env_request_s2 && env_good_seen_s2 && env_age_ok_s2;
    end
  end

  assign env_lane_join_s2 = align_env_first_row_s2 && env_align_join_ready_s2;

  wv_lane_rx #(
      .DEPTH(DEPTH),
      .AGE_W(AGE_W),
      .END_W(END_W)
  ) u_lane_rx (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rx_valid                (rx_valid),
      .rx_data                 (rx_data),
      .rx_sideband             (rx_sideband),
      .lane_align_frame_good_s2(lane_align_frame_good_s2),
      .lane_align_break_s2     (lane_align_break_s2),
      .lane_align_head_tick_s2 (lane_align_head_tick_s2),
      .lane_align_end_tick_s2  (lane_align_end_tick_s2),
      .lane_align_end_age_s2   (lane_align_end_age_s2),
      .lane_align_run_full_s2  (lane_align_run_full_s2),
      .lane_align_zero_s1      (lane_env_zero_s1),
      .lane_align_zero_age_s2  (lane_env_zero_age_s2),
      .align_lane_read_s2      (align_lane_read_s2),
      .align_lane_row_s2       (align_lane_row_s2),
      .align_lane_join_s2      (env_lane_join_s2),
      .lane_out_word_s2        (lane_out_word_s2),
      .lane_align_word_bad_s2  (lane_align_word_bad_s2),
      .lane_align_word_fail_s2 (lane_align_word_fail_s2),
      .lane_align_lap_fail_s2  (lane_align_lap_fail_s2),
      .lane_align_tick_s2      (lane_align_tick_s2),
      .lane_align_id_bad_s2    (lane_align_id_bad_s2),
      .lane_align_crc_bad_s2   (lane_align_crc_bad_s2),
      .lane_align_fill_s2      (lane_align_fill_s2),
      .lane_fifo_push_s1       (lane_fifo_push_s1),
      .lane_fifo_waddr_s1      (lane_fifo_waddr_s1),
      .lane_fifo_raddr_s2      (lane_fifo_raddr_s2)
  );

endmodule
