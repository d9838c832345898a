module wv_link_rx
  import wv_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic         [NUM_LANES-1:0]                 rx_valid,
    input  logic         [NUM_LANES-1:0][    DATA_W-1:0] rx_data,
    input  logic         [NUM_LANES-1:0][SIDEBAND_W-1:0] rx_sideband,
    input  logic         [NUM_LANES-1:0]                 ctrl_rx_lane_en,
    input  logic                                         ctrl_rx_realign,
    output raw_row_t                                     rx_solver_row,
    output logic                                         rx_solver_rec_valid,
    output tick_rec_t                                    rx_solver_rec,
    output align_state_e                                 rx_ctrl_state,
    output logic         [NUM_LANES-1:0]                 rx_ctrl_in_sync,
    output lane_events_t [NUM_LANES-1:0]                 rx_ctrl_lane_events,
    output logic                                         rx_ctrl_adopt,
    output logic                                         rx_ctrl_stretch,
    output logic                                         rx_spy_valid,
    output logic         [    ROW_W-1:0]                 rx_spy_row,
    output lane_word_t   [NUM_LANES-1:0]                 rx_spy_words
);

  // Nine entries hold a word for read delays 1 to 9, because the word written in the cycle in
  // which the oldest one is read may take its entry.
  localparam int unsigned DEPTH = 9;
  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned END_W = 6;

  logic       [NUM_LANES-1:0]             lane_align_frame_good_s2;
  logic       [NUM_LANES-1:0]             lane_align_break_s2;
  logic       [NUM_LANES-1:0][TICK_W-1:0] lane_align_head_tick_s2;
  logic       [NUM_LANES-1:0][TICK_W-1:0] lane_align_end_tick_s2;
  logic       [NUM_LANES-1:0][ END_W-1:0] lane_align_end_age_s2;
  logic       [NUM_LANES-1:0]             lane_align_run_full_s2;
  logic       [NUM_LANES-1:0]             lane_align_zero_s1;
  logic       [NUM_LANES-1:0][ AGE_W-1:0] lane_align_zero_age_s2;
  logic       [NUM_LANES-1:0][ PTR_W-1:0] lane_align_fill_s2;
  logic       [NUM_LANES-1:0]             lane_align_word_bad_s2;
  logic       [NUM_LANES-1:0]             lane_align_word_fail_s2;
  logic       [NUM_LANES-1:0]             lane_align_lap_fail_s2;
  logic       [NUM_LANES-1:0][TICK_W-1:0] lane_align_tick_s2;
  logic       [NUM_LANES-1:0]             lane_align_id_bad_s2;
  logic       [NUM_LANES-1:0]             lane_align_crc_bad_s2;
  lane_word_t [NUM_LANES-1:0]             lane_out_word_s2;

  logic                                   align_lane_read_s2;
  logic       [    ROW_W-1:0]             align_lane_row_s2;
  logic       [NUM_LANES-1:0]             align_lane_join_s2;

  // fifo traffic, observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NUM_LANES-1:0]             lane_fifo_push_s1;
  logic       [NUM_LANES-1:0][ PTR_W-1:0] lane_fifo_waddr_s1;
  logic       [NUM_LANES-1:0][ PTR_W-1:0] lane_fifo_raddr_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                   read_s3;
  logic       [    ROW_W-1:0]             row_s3;
  lane_word_t [NUM_LANES-1:0]             words_s3;

  // lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    wv_lane_rx #(
        .LANE (SIDEBAND_W'(lane)),
        .DEPTH(DEPTH),
        .AGE_W(AGE_W),
        .END_W(END_W)
    ) u_lane_rx (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .rx_valid                (rx_valid[lane]),
        .rx_data                 (rx_data[lane]),
        .rx_sideband             (rx_sideband[lane]),
        .lane_align_frame_good_s2(lane_align_frame_good_s2[lane]),
        .lane_align_break_s2     (lane_align_break_s2[lane]),
        .lane_align_head_tick_s2 (lane_align_head_tick_s2[lane]),
        .lane_align_end_tick_s2  (lane_align_end_tick_s2[lane]),
        .lane_align_end_age_s2   (lane_align_end_age_s2[lane]),
        .lane_align_run_full_s2  (lane_align_run_full_s2[lane]),
        .lane_align_zero_s1      (lane_align_zero_s1[lane]),
        .lane_align_zero_age_s2  (lane_align_zero_age_s2[lane]),
        .align_lane_read_s2      (align_lane_read_s2),
        .align_lane_row_s2       (align_lane_row_s2),
        .align_lane_join_s2      (align_lane_join_s2[lane]),
        .lane_out_word_s2        (lane_out_word_s2[lane]),
        .lane_align_word_bad_s2  (lane_align_word_bad_s2[lane]),
        .lane_align_word_fail_s2 (lane_align_word_fail_s2[lane]),
        .lane_align_lap_fail_s2  (lane_align_lap_fail_s2[lane]),
        .lane_align_tick_s2      (lane_align_tick_s2[lane]),
        .lane_align_id_bad_s2    (lane_align_id_bad_s2[lane]),
        .lane_align_crc_bad_s2   (lane_align_crc_bad_s2[lane]),
        .lane_align_fill_s2      (lane_align_fill_s2[lane]),
        .lane_fifo_push_s1       (lane_fifo_push_s1[lane]),
        .lane_fifo_waddr_s1      (lane_fifo_waddr_s1[lane]),
        .lane_fifo_raddr_s2      (lane_fifo_raddr_s2[lane])
    );
  end

  // aligner
  wv_aligner #(
      .DEPTH(DEPTH),
      .AGE_W(AGE_W),
      .END_W(END_W)
  ) u_aligner (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_rx_lane_en         (ctrl_rx_lane_en),
      .ctrl_rx_realign         (ctrl_rx_realign),
      .lane_align_frame_good_s2(lane_align_frame_good_s2),
      .lane_align_break_s2     (lane_align_break_s2),
      .lane_align_head_tick_s2 (lane_align_head_tick_s2),
      .lane_align_end_tick_s2  (lane_align_end_tick_s2),
      .lane_align_end_age_s2   (lane_align_end_age_s2),
      .lane_align_run_full_s2  (lane_align_run_full_s2),
      .lane_align_zero_s1      (lane_align_zero_s1),
      .lane_align_zero_age_s2  (lane_align_zero_age_s2),
      .lane_align_fill_s2      (lane_align_fill_s2),
      .lane_align_word_bad_s2  (lane_align_word_bad_s2),
      .lane_align_word_fail_s2 (lane_align_word_fail_s2),
      .lane_align_lap_fail_s2  (lane_align_lap_fail_s2),
      .lane_align_tick_s2      (lane_align_tick_s2),
      .lane_align_id_bad_s2    (lane_align_id_bad_s2),
      .lane_align_crc_bad_s2   (lane_align_crc_bad_s2),
      .align_lane_read_s2      (align_lane_read_s2),
      .align_lane_row_s2       (align_lane_row_s2),
      .align_lane_join_s2      (align_lane_join_s2),
      .rx_solver_rec_valid     (rx_solver_rec_valid),
      .rx_solver_rec           (rx_solver_rec),
      .rx_ctrl_state           (rx_ctrl_state),
      .rx_ctrl_in_sync         (rx_ctrl_in_sync),
      .rx_ctrl_lane_events     (rx_ctrl_lane_events),
      .rx_ctrl_adopt           (rx_ctrl_adopt),
      .rx_ctrl_stretch         (rx_ctrl_stretch)
  );

  // read stage register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s3 <= 1'b0;
    end else begin
      read_s3 <= align_lane_read_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (align_lane_read_s2) begin
      row_s3   <= align_lane_row_s2;
      words_s3 <= lane_out_word_s2;
    end
  end

  assign rx_solver_row.valid = read_s3;
  assign rx_solver_row.row   = row_s3;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_towers
    assign rx_solver_row.towers[2*lane]   = words_s3[lane].data[RAW_W*2-1:0];
    assign rx_solver_row.towers[2*lane+1] = words_s3[lane].data[RAW_W*4-1:RAW_W*2];
  end

  assign rx_spy_valid = read_s3;
  assign rx_spy_row   = row_s3;
  assign rx_spy_words = words_s3;

endmodule
