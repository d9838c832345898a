module wv_cover_pf_calo_slots
  import wv_bdt_pkg::frame_end_t;
(
    input logic       clk,
    input logic       rst_n,
    input frame_end_t calo_rx_end_x1,
    input logic       taken_clear_x1,
    input logic       bad_x1,
    input logic       lane_error_x1,
    input logic       upstream_fill
);

  logic good_end;

  assign good_end = calo_rx_end_x1.valid && !bad_x1;

  // calo flag bits 0 and 5 of good frames, alone and together
  c_lane_error_flag :
  cover property (@(posedge clk) disable iff (!rst_n) good_end && lane_error_x1 && !upstream_fill);

  c_upstream_error_flag :
  cover property (@(posedge clk) disable iff (!rst_n) good_end && !lane_error_x1 && upstream_fill);

  c_both_flags :
  cover property (@(posedge clk) disable iff (!rst_n) good_end && lane_error_x1 && upstream_fill);

  // a frame that starts on its word 15
  c_frame_on_last_word :
  cover property (@(posedge clk) disable iff (!rst_n) calo_rx_end_x1.valid && taken_clear_x1);

endmodule

bind wv_pf_calo_slots wv_cover_pf_calo_slots u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .calo_rx_end_x1(calo_rx_end_x1),
    .taken_clear_x1(taken_clear_x1),
    .bad_x1        (bad_x1),
    .lane_error_x1 (lane_error_x1),
    .upstream_fill (upstream_fill)
);
