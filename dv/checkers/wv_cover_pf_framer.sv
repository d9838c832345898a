module wv_cover_pf_framer (
    input logic       clk,
    input logic       rst_n,
    input logic       tx_valid,
    input logic       framer_ctrl_frame_out,
    input logic [1:0] header_pending
);

  // output frames back to back, and a second pass's header in before the first's words
  c_frames_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) framer_ctrl_frame_out && $past(tx_valid));

  c_two_headers_pending :
  cover property (@(posedge clk) disable iff (!rst_n) &header_pending);

endmodule

bind wv_pf_framer wv_cover_pf_framer u_cover (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tx_valid             (tx_valid),
    .framer_ctrl_frame_out(framer_ctrl_frame_out),
    .header_pending       (header_pending)
);
