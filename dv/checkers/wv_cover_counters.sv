module wv_cover_counters
  import wv_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     apb_counters_clear,
    input lane_events_t [     NUM_LANES-1:0]                        rx_ctrl_lane_events,
    input logic                                                     rx_ctrl_adopt,
    input logic                                                     rx_ctrl_stretch,
    input logic                                                     framer_ctrl_frame_sent,
    input logic         [     NUM_LANES-1:0][3:0][LANE_COUNT_W-1:0] counters_apb_lane,
    input logic         [ FRAME_COUNT_W-1:0]                        counters_apb_frames_sent,
    input logic         [GLOBAL_COUNT_W-1:0]                        counters_apb_adoptions,
    input logic         [GLOBAL_COUNT_W-1:0]                        counters_apb_stretches
);

  logic lane_saturated;
  logic lane_nonzero;

  always_comb begin
    lane_saturated = 1'b0;
    lane_nonzero   = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int kind = 0; kind < 4; kind++) begin
        lane_saturated |= &counters_apb_lane[lane][kind];
        lane_nonzero |= counters_apb_lane[lane][kind] != '0;
      end
    end
  end

  // saturation
  c_lane_counter_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) lane_saturated);

  c_frames_sent_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) &counters_apb_frames_sent);

  c_adoptions_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) &counters_apb_adoptions);

  c_stretches_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) &counters_apb_stretches);

  // clear, also in the cycle of an event
  c_clear_lane_counts :
  cover property (@(posedge clk) disable iff (!rst_n) apb_counters_clear && lane_nonzero);

  c_clear_with_lane_event :
  cover property (@(posedge clk) disable iff (!rst_n) apb_counters_clear && |rx_ctrl_lane_events);

  c_clear_with_frame_sent :
  cover property (@(posedge clk) disable iff (!rst_n) apb_counters_clear && framer_ctrl_frame_sent);

  c_clear_with_adoption :
  cover property (@(posedge clk) disable iff (!rst_n) apb_counters_clear && rx_ctrl_adopt);

  c_clear_with_stretch :
  cover property (@(posedge clk) disable iff (!rst_n) apb_counters_clear && rx_ctrl_stretch);

endmodule

bind wv_counters wv_cover_counters u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .apb_counters_clear(apb_counters_clear),
    .rx_ctrl_lane_events(rx_ctrl_lane_events),
    .rx_ctrl_adopt(rx_ctrl_adopt),
    .rx_ctrl_stretch(rx_ctrl_stretch),
    .framer_ctrl_frame_sent(framer_ctrl_frame_sent),
    .counters_apb_lane(counters_apb_lane),
    .counters_apb_frames_sent(counters_apb_frames_sent),
    .counters_apb_adoptions(counters_apb_adoptions),
    .counters_apb_stretches(counters_apb_stretches)
);
