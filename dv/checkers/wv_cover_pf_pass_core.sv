module wv_cover_pf_pass_core
  import wv_pf_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input pass_track_t front_core_track_r1,
    input logic        valid_r6,
    input logic        core_final_handoff_r22
);

  logic first_r1;

  assign first_r1 = front_core_track_r1.valid && front_core_track_r1.first;

  // passes back to back and after a gap
  c_passes_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) first_r1 && $past(front_core_track_r1.valid));

  c_pass_after_gap :
  cover property (@(posedge clk) disable iff (!rst_n) first_r1 && !$past(
      front_core_track_r1.valid
  ));

  // reset with tracks in the stages, and in the hand-off cycle
  c_reset_during_tracks :
  cover property (@(posedge clk) rst_n && valid_r6 ##1 !rst_n);

  c_reset_at_handoff :
  cover property (@(posedge clk) rst_n && core_final_handoff_r22 ##1 !rst_n);

endmodule

bind wv_pf_pass_core wv_cover_pf_pass_core u_cover (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .front_core_track_r1   (front_core_track_r1),
    .valid_r6              (valid_r6),
    .core_final_handoff_r22(core_final_handoff_r22)
);
