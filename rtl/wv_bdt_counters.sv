module wv_bdt_counters
  import wv_bdt_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           apb_counters_clear,
    input  rx_events_t                     rx_ctrl_events,
    input  logic                           framer_ctrl_frame_out,
    input  logic                           framer_ctrl_passes_valid,
    input  logic       [   PASS_INC_W-1:0] framer_ctrl_jet_passes,
    input  logic       [   PASS_INC_W-1:0] framer_ctrl_eg_passes,
    output logic       [FRAME_COUNT_W-1:0] counters_apb_frames_in,
    output logic       [FRAME_COUNT_W-1:0] counters_apb_frames_out,
    output logic       [EVENT_COUNT_W-1:0] counters_apb_crc_err,
    output logic       [EVENT_COUNT_W-1:0] counters_apb_framing_err,
    output logic       [EVENT_COUNT_W-1:0] counters_apb_strays,
    output logic       [EVENT_COUNT_W-1:0] counters_apb_lost,
    output logic       [ PASS_COUNT_W-1:0] counters_apb_jet_passes,
    output logic       [ PASS_COUNT_W-1:0] counters_apb_eg_passes
);

  localparam int unsigned NUM_FRAME_COUNTERS = 2;
  localparam int unsigned NUM_EVENT_COUNTERS = 4;

  logic [NUM_FRAME_COUNTERS-1:0]                    frame_event;
  logic [NUM_FRAME_COUNTERS-1:0][FRAME_COUNT_W-1:0] frame_count;
  logic [NUM_EVENT_COUNTERS-1:0]                    error_event;
  logic [NUM_EVENT_COUNTERS-1:0][EVENT_COUNT_W-1:0] error_count;
  logic [       NUM_CLASSES-1:0][   PASS_INC_W-1:0] pass_add;
  logic [       NUM_CLASSES-1:0][ PASS_COUNT_W-1:0] pass_count;

  // frame counters, in register order
  assign frame_event = {framer_ctrl_frame_out, rx_ctrl_events.frame_in};

  for (genvar kind = 0; kind < NUM_FRAME_COUNTERS; kind++) begin : g_frame
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_count[kind] <= '0;
      end else if (apb_counters_clear) begin
        frame_count[kind] <= FRAME_COUNT_W'(frame_event[kind]);
      end else if (frame_event[kind] && !(&frame_count[kind])) begin
        frame_count[kind] <= frame_count[kind] + 1'b1;
      end
    end
  end

  assign counters_apb_frames_in = frame_count[0];
  assign counters_apb_frames_out = frame_count[1];

  // receiver error counters, in register order
  assign error_event = {
    rx_ctrl_events.lost,
    rx_ctrl_events.stray,
    rx_ctrl_events.framing_error,
    rx_ctrl_events.crc_error
  };

  for (genvar kind = 0; kind < NUM_EVENT_COUNTERS; kind++) begin : g_error
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_count[kind] <= '0;
      end else if (apb_counters_clear) begin
        error_count[kind] <= EVENT_COUNT_W'(error_event[kind]);
      end else if (error_event[kind] && !(&error_count[kind])) begin
        error_count[kind] <= error_count[kind] + 1'b1;
      end
    end
  end

  assign counters_apb_crc_err     = error_count[0];
  assign counters_apb_framing_err = error_count[1];
  assign counters_apb_strays      = error_count[2];
  assign counters_apb_lost        = error_count[3];

  // pass counters, a frame's count added at its word 15
  assign pass_add[CLASS_JET]      = framer_ctrl_passes_valid ? framer_ctrl_jet_passes : '0;
  assign pass_add[CLASS_EG]       = framer_ctrl_passes_valid ? framer_ctrl_eg_passes : '0;

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_pass
    logic [PASS_COUNT_W:0] pass_sum;

    assign pass_sum = {1'b0, pass_count[class_index]} + (PASS_COUNT_W + 1)'(pass_add[class_index]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass_count[class_index] <= '0;
      end else if (apb_counters_clear) begin
        pass_count[class_index] <= PASS_COUNT_W'(pass_add[class_index]);
      end else if (framer_ctrl_passes_valid) begin
        pass_count[class_index] <= pass_sum[PASS_COUNT_W] ? '1 : pass_sum[PASS_COUNT_W-1:0];
      end
    end
  end

  assign counters_apb_jet_passes = pass_count[CLASS_JET];
  assign counters_apb_eg_passes  = pass_count[CLASS_EG];

endmodule
