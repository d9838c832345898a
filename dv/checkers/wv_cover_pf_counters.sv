module wv_cover_pf_counters
  import wv_pf_pkg::*;
#(
    parameter int unsigned NUM_FRAME_COUNTERS = 3,
    parameter int unsigned NUM_EVENT_COUNTERS = 13
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             apb_counters_clear,
    input logic [NUM_FRAME_COUNTERS-1:0]                    frame_pulse,
    input logic [NUM_FRAME_COUNTERS-1:0][FRAME_COUNT_W-1:0] frame_count,
    input logic [NUM_EVENT_COUNTERS-1:0]                    event_pulse,
    input logic [NUM_EVENT_COUNTERS-1:0][EVENT_COUNT_W-1:0] event_count,
    input logic                                             core_ctrl_fake_r6,
    input logic [      FAKE_COUNT_W-1:0]                    fake_count
);

  logic [NUM_FRAME_COUNTERS-1:0] frame_full;
  logic [NUM_EVENT_COUNTERS-1:0] event_full;

  always_comb begin
    for (int counter = 0; counter < NUM_FRAME_COUNTERS; counter++) begin
      frame_full[counter] = &frame_count[counter];
    end
    for (int counter = 0; counter < NUM_EVENT_COUNTERS; counter++) begin
      event_full[counter] = &event_count[counter];
    end
  end

  // a clear in the cycle of an event of each counter group
  c_clear_with_frame_count :
  cover property (@(posedge clk) disable iff (!rst_n) apb_counters_clear && |frame_pulse);

  c_clear_with_event_count :
  cover property (@(posedge clk) disable iff (!rst_n) apb_counters_clear && |event_pulse);

  c_clear_with_fake_track :
  cover property (@(posedge clk) disable iff (!rst_n) apb_counters_clear && core_ctrl_fake_r6);

  // saturation, with an event that the full counter drops
  c_event_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      !apb_counters_clear && |(event_full & event_pulse));

  c_frame_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      !apb_counters_clear && |(frame_full & frame_pulse));

  c_fake_tracks_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      !apb_counters_clear && core_ctrl_fake_r6 && &fake_count);

endmodule

bind wv_pf_counters wv_cover_pf_counters #(
    .NUM_FRAME_COUNTERS(NUM_FRAME_COUNTERS),
    .NUM_EVENT_COUNTERS(NUM_EVENT_COUNTERS)
) u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .apb_counters_clear(apb_counters_clear),
    .frame_pulse       (frame_pulse),
    .frame_count       (frame_count),
    .event_pulse       (event_pulse),
    .event_count       (event_count),
    .core_ctrl_fake_r6 (core_ctrl_fake_r6),
    .fake_count        (fake_count)
);
