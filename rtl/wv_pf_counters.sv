module wv_pf_counters
  import wv_bdt_pkg::rx_events_t;
  import wv_pf_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             apb_counters_clear,
    input  rx_events_t                       calo_rx_events,
    input  rx_events_t                       track_rx_events,
    input  calo_events_t                     front_ctrl_calo_events,
    input  slot_events_t                     front_ctrl_slot_events,
    input  pass_events_t                     front_ctrl_pass_events,
    input  logic                             core_ctrl_fake_r6,
    input  logic                             framer_ctrl_frame_out,
    output logic         [FRAME_COUNT_W-1:0] counters_apb_calo_frames_in,
    output logic         [FRAME_COUNT_W-1:0] counters_apb_track_frames_in,
    output logic         [FRAME_COUNT_W-1:0] counters_apb_frames_out,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_calo_crc_err,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_calo_framing_err,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_calo_strays,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_calo_lost,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_calo_upstream_err,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_track_crc_err,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_track_framing_err,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_track_strays,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_track_lost,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_track_missing,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_track_dropped,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_track_unused,
    output logic         [ FAKE_COUNT_W-1:0] counters_apb_fake_tracks,
    output logic         [EVENT_COUNT_W-1:0] counters_apb_no_vertex
);

  localparam int unsigned NUM_FRAME_COUNTERS = 3;
  localparam int unsigned NUM_EVENT_COUNTERS = 13;

  logic [NUM_FRAME_COUNTERS-1:0]                    frame_pulse;
  logic [NUM_FRAME_COUNTERS-1:0][FRAME_COUNT_W-1:0] frame_count;
  logic [NUM_EVENT_COUNTERS-1:0]                    event_pulse;
  logic [NUM_EVENT_COUNTERS-1:0][EVENT_COUNT_W-1:0] event_count;
  logic [      FAKE_COUNT_W-1:0]                    fake_count;

  // A clear loads the event of its own cycle, so the count after a clear is that cycle's.

  // frame counters, in register order
  assign frame_pulse = {framer_ctrl_frame_out, track_rx_events.frame_in, calo_rx_events.frame_in};

  for (genvar counter = 0; counter < NUM_FRAME_COUNTERS; counter++) begin : g_frame
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_count[counter] <= '0;
      end else if (apb_counters_clear) begin
        frame_count[counter] <= FRAME_COUNT_W'(frame_pulse[counter]);
      end else if (frame_pulse[counter] && !(&frame_count[counter])) begin
        frame_count[counter] <= frame_count[counter] + 1'b1;
      end
    end
  end

  assign counters_apb_calo_frames_in = frame_count[0];
  assign counters_apb_track_frames_in = frame_count[1];
  assign counters_apb_frames_out = frame_count[2];

  // error and slot counters, in register order
  assign event_pulse = {
    front_ctrl_pass_events.no_vertex,
    front_ctrl_slot_events.unused,
    front_ctrl_slot_events.dropped,
    front_ctrl_pass_events.missing,
    track_rx_events.lost,
    track_rx_events.stray,
    track_rx_events.framing_error,
    track_rx_events.crc_error,
    front_ctrl_calo_events.upstream_error,
    calo_rx_events.lost,
    calo_rx_events.stray,
    calo_rx_events.framing_error,
    calo_rx_events.crc_error
  };

  for (genvar counter = 0; counter < NUM_EVENT_COUNTERS; counter++) begin : g_event
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        event_count[counter] <= '0;
      end else if (apb_counters_clear) begin
        event_count[counter] <= EVENT_COUNT_W'(event_pulse[counter]);
      end else if (event_pulse[counter] && !(&event_count[counter])) begin
        event_count[counter] <= event_count[counter] + 1'b1;
      end
    end
  end

  assign counters_apb_calo_crc_err      = event_count[0];
  assign counters_apb_calo_framing_err  = event_count[1];
  assign counters_apb_calo_strays       = event_count[2];
  assign counters_apb_calo_lost         = event_count[3];
  assign counters_apb_calo_upstream_err = event_count[4];
  assign counters_apb_track_crc_err     = event_count[5];
  assign counters_apb_track_framing_err = event_count[6];
  assign counters_apb_track_strays      = event_count[7];
  assign counters_apb_track_lost        = event_count[8];
  assign counters_apb_track_missing     = event_count[9];
  assign counters_apb_track_dropped     = event_count[10];
  assign counters_apb_track_unused      = event_count[11];
  assign counters_apb_no_vertex         = event_count[12];

  // fake tracks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fake_count <= '0;
    end else if (apb_counters_clear) begin
      fake_count <= FAKE_COUNT_W'(core_ctrl_fake_r6);
    end else if (core_ctrl_fake_r6 && !(&fake_count)) begin
      fake_count <= fake_count + 1'b1;
    end
  end

  assign counters_apb_fake_tracks = fake_count;

endmodule
