module wv_cover_pf_pass_reader
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pf_pkg::*;
#(
    parameter int unsigned AGE_W = 5
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            start_r0,
    input logic                            reading_r0,
    input logic                            calo_reader_error,
    input logic                            calo_reader_lane_error,
    input logic      [NUM_TRACK_SLOTS-1:0] match_r0,
    input logic                            missing_r0,
    input logic                            track_bad_x1,
    input logic      [          AGE_W-1:0] track_bad_age,
    input logic                            vertex_valid_r0,
    input pass_cfg_t                       ctrl_front_cfg
);

  localparam int unsigned ERROR_WINDOW = WORDS_PER_FRAME + 1;

  // slot selection
  c_both_slots_match :
  cover property (@(posedge clk) disable iff (!rst_n) start_r0 && !calo_reader_error && &match_r0);

  c_track_frame_missing :
  cover property (@(posedge clk) disable iff (!rst_n) start_r0 && missing_r0);

  c_calo_error_pass :
  cover property (@(posedge clk) disable iff (!rst_n) start_r0 && calo_reader_error);

  c_calo_error_pass_with_match :
  cover property (@(posedge clk) disable iff (!rst_n) start_r0 && calo_reader_error && |match_r0);

  c_lane_error_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_r0 && calo_reader_lane_error && !calo_reader_error);

  c_no_vertex :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_r0 && !calo_reader_error && |match_r0 && !vertex_valid_r0);

  // bad track frames ending in p - 18 and p - 2, and one cycle outside either
  c_track_error_early_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_r0 && missing_r0 && track_bad_age == AGE_W'(ERROR_WINDOW));

  c_track_error_past_early_edge :
  cover property (@(posedge clk) disable iff (!rst_n) start_r0 && missing_r0 && $past(
      track_bad_age
  ) == AGE_W'(ERROR_WINDOW) && !$past(
      track_bad_x1
  ));

  c_track_error_late_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_r0 && missing_r0 && track_bad_age == AGE_W'(1));

  c_track_error_past_late_edge :
  cover property (@(posedge clk) disable iff (!rst_n) start_r0 && missing_r0 && track_bad_x1);

  // settings written in the last cycle that a pass takes them, and one cycle later
  c_setting_at_cutoff :
  cover property (@(posedge clk) disable iff (!rst_n) start_r0 && ctrl_front_cfg != $past(
      ctrl_front_cfg
  ));

  c_setting_after_cutoff :
  cover property (@(posedge clk) disable iff (!rst_n) $past(
      start_r0
  ) && ctrl_front_cfg != $past(
      ctrl_front_cfg
  ));

  // reset while a pass reads its tracks
  c_reset_during_pass :
  cover property (@(posedge clk) rst_n && reading_r0 ##1 !rst_n);

endmodule

bind wv_pf_pass_reader wv_cover_pf_pass_reader #(
    .AGE_W(AGE_W)
) u_cover (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .start_r0              (start_r0),
    .reading_r0            (reading_r0),
    .calo_reader_error     (calo_reader_error),
    .calo_reader_lane_error(calo_reader_lane_error),
    .match_r0              (match_r0),
    .missing_r0            (missing_r0),
    .track_bad_x1          (track_bad_x1),
    .track_bad_age         (track_bad_age),
    .vertex_valid_r0       (slots_reader_vertex_r0.valid),
    .ctrl_front_cfg        (ctrl_front_cfg)
);
