module wv_counters
  import wv_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     apb_counters_clear,
    input  lane_events_t [     NUM_LANES-1:0]                        rx_ctrl_lane_events,
    input  logic                                                     rx_ctrl_adopt,
    input  logic                                                     rx_ctrl_stretch,
    input  logic                                                     framer_ctrl_frame_sent,
    output logic         [     NUM_LANES-1:0][3:0][LANE_COUNT_W-1:0] counters_apb_lane,
    output logic         [ FRAME_COUNT_W-1:0]                        counters_apb_frames_sent,
    output logic         [GLOBAL_COUNT_W-1:0]                        counters_apb_adoptions,
    output logic         [GLOBAL_COUNT_W-1:0]                        counters_apb_stretches
);

  // lane counters, in register order: crc, framing, slip, skew
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [3:0] lane_event;

    assign lane_event = {
      rx_ctrl_lane_events[lane].skew,
      rx_ctrl_lane_events[lane].slip,
      rx_ctrl_lane_events[lane].framing,
      rx_ctrl_lane_events[lane].crc
    };

    for (genvar kind = 0; kind < 4; kind++) begin : g_kind
      logic [LANE_COUNT_W-1:0] count;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count <= '0;
        end else if (apb_counters_clear) begin
          count <= LANE_COUNT_W'(lane_event[kind]);
        end else if (lane_event[kind] && !(&count)) begin
          count <= count + 1'b1;
        end
      end

      assign counters_apb_lane[lane][kind] = count;
    end
  end

  // global counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_apb_frames_sent <= '0;
    end else if (apb_counters_clear) begin
      counters_apb_frames_sent <= FRAME_COUNT_W'(framer_ctrl_frame_sent);
    end else if (framer_ctrl_frame_sent && !(&counters_apb_frames_sent)) begin
      counters_apb_frames_sent <= counters_apb_frames_sent + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_apb_adoptions <= '0;
    end else if (apb_counters_clear) begin
      counters_apb_adoptions <= GLOBAL_COUNT_W'(rx_ctrl_adopt);
    end else if (rx_ctrl_adopt && !(&counters_apb_adoptions)) begin
      counters_apb_adoptions <= counters_apb_adoptions + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_apb_stretches <= '0;
    end else if (apb_counters_clear) begin
      counters_apb_stretches <= GLOBAL_COUNT_W'(rx_ctrl_stretch);
    end else if (rx_ctrl_stretch && !(&counters_apb_stretches)) begin
      counters_apb_stretches <= counters_apb_stretches + 1'b1;
    end
  end

endmodule
