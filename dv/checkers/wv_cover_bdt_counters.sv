module wv_cover_bdt_counters
  import wv_bdt_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           apb_counters_clear,
    input rx_events_t                     rx_ctrl_events,
    input logic                           framer_ctrl_frame_out,
    input logic                           framer_ctrl_passes_valid,
    input logic       [   PASS_INC_W-1:0] framer_ctrl_jet_passes,
    input logic       [   PASS_INC_W-1:0] framer_ctrl_eg_passes,
    input logic       [EVENT_COUNT_W-1:0] counters_apb_strays
);

  // clear in the cycle of each counter's event
  c_clear_with_frame_in :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_counters_clear && rx_ctrl_events.frame_in);

  c_clear_with_frame_out :
  cover property (@(posedge clk) disable iff (!rst_n) apb_counters_clear && framer_ctrl_frame_out);

  c_clear_with_crc_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_counters_clear && rx_ctrl_events.crc_error);

  c_clear_with_framing_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_counters_clear && rx_ctrl_events.framing_error);

  c_clear_with_stray :
  cover property (@(posedge clk) disable iff (!rst_n) apb_counters_clear && rx_ctrl_events.stray);

  c_clear_with_lost_frame :
  cover property (@(posedge clk) disable iff (!rst_n) apb_counters_clear && rx_ctrl_events.lost);

  c_clear_with_jet_passes :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_counters_clear && framer_ctrl_passes_valid && framer_ctrl_jet_passes != '0);

  c_clear_with_eg_passes :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_counters_clear && framer_ctrl_passes_valid && framer_ctrl_eg_passes != '0);

  // saturation
  c_strays_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) &counters_apb_strays);

endmodule

bind wv_bdt_counters wv_cover_bdt_counters u_cover (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .apb_counters_clear      (apb_counters_clear),
    .rx_ctrl_events          (rx_ctrl_events),
    .framer_ctrl_frame_out   (framer_ctrl_frame_out),
    .framer_ctrl_passes_valid(framer_ctrl_passes_valid),
    .framer_ctrl_jet_passes  (framer_ctrl_jet_passes),
    .framer_ctrl_eg_passes   (framer_ctrl_eg_passes),
    .counters_apb_strays     (counters_apb_strays)
);
