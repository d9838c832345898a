module wv_pf_ctrl_checker
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_bdt_pkg::rx_events_t;
  import wv_pf_pkg::*;
#(
    parameter int unsigned TRACK_WAIT = 8
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W-1:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic apb_counters_clear,
    input rx_events_t calo_rx_events,
    input rx_events_t track_rx_events,
    input calo_events_t front_ctrl_calo_events,
    input slot_events_t front_ctrl_slot_events,
    input pass_events_t front_ctrl_pass_events,
    input slot_status_t [NUM_TRACK_SLOTS-1:0] front_ctrl_slot_status,
    input logic front_ctrl_turn,
    input logic core_ctrl_fake_r6,
    input logic framer_ctrl_frame_out,
    input pass_cfg_t ctrl_front_cfg,
    input logic [SIDEBAND_W-1:0] ctrl_calo_lane_id,
    input logic [SIDEBAND_W-1:0] ctrl_track_lane_id,
    input logic [FRAME_COUNT_W-1:0] counters_apb_calo_frames_in,
    input logic [FRAME_COUNT_W-1:0] counters_apb_track_frames_in,
    input logic [FRAME_COUNT_W-1:0] counters_apb_frames_out,
    input logic [EVENT_COUNT_W-1:0] counters_apb_calo_crc_err,
    input logic [EVENT_COUNT_W-1:0] counters_apb_calo_framing_err,
    input logic [EVENT_COUNT_W-1:0] counters_apb_calo_strays,
    input logic [EVENT_COUNT_W-1:0] counters_apb_calo_lost,
    input logic [EVENT_COUNT_W-1:0] counters_apb_calo_upstream_err,
    input logic [EVENT_COUNT_W-1:0] counters_apb_track_crc_err,
    input logic [EVENT_COUNT_W-1:0] counters_apb_track_framing_err,
    input logic [EVENT_COUNT_W-1:0] counters_apb_track_strays,
    input logic [EVENT_COUNT_W-1:0] counters_apb_track_lost,
    input logic [EVENT_COUNT_W-1:0] counters_apb_track_missing,
    input logic [EVENT_COUNT_W-1:0] counters_apb_track_dropped,
    input logic [EVENT_COUNT_W-1:0] counters_apb_track_unused,
    input logic [FAKE_COUNT_W-1:0] counters_apb_fake_tracks,
    input logic [EVENT_COUNT_W-1:0] counters_apb_no_vertex
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned LAST_SETTING_WORD = ADDR_SLOPE_NEUTRAL / 4;
  localparam int unsigned FIRST_COUNTER_WORD = ADDR_CALO_FRAMES_IN / 4;
  localparam int unsigned NUM_COUNTERS = 17;
  localparam int unsigned COUNT_W = 33;

  logic                                       apb_setup;
  logic                                       apb_access;
  logic                                       apb_done;
  logic [         WORD_W-1:0]                 word;
  logic                                       listed;
  logic                                       writable;
  logic [     APB_DATA_W-1:0]                 write_mask;
  logic [     APB_DATA_W-1:0]                 read_expect;
  logic [LAST_SETTING_WORD:0][APB_DATA_W-1:0] setting_word;
  logic [LAST_SETTING_WORD:0][APB_DATA_W-1:0] setting_mask;

  logic [   NUM_COUNTERS-1:0][   COUNT_W-1:0] count_value;
  logic [   NUM_COUNTERS-1:0][   COUNT_W-1:0] count_max;
  logic [   NUM_COUNTERS-1:0]                 count_event;
  logic [   NUM_COUNTERS-1:0][   COUNT_W-1:0] count_next;

  assign apb_setup = psel && !penable;
  assign apb_access = psel && penable;
  assign apb_done = apb_access && pready;

  // register map, by word address
  assign word = paddr[APB_ADDR_W-1:2];
  assign listed = paddr[1:0] == 2'b00 && (word <= WORD_W'(ADDR_OUT_LANE_ID / 4) ||
      (word >= WORD_W'(ADDR_DZ_MAX / 4) && word <= WORD_W'(LAST_SETTING_WORD)) ||
      (word >= WORD_W'(FIRST_COUNTER_WORD) && word < WORD_W'(FIRST_COUNTER_WORD + NUM_COUNTERS)));

  // writable registers as stored, with their field masks
  always_comb begin
    setting_word = '0;
    setting_mask = '0;
    setting_word[ADDR_CTRL/4] = APB_DATA_W'(ctrl_front_cfg.puppi_en);
    setting_mask[ADDR_CTRL/4] = 32'h0000_0001;
    setting_word[ADDR_CALO_LANE_ID/4] = APB_DATA_W'(ctrl_calo_lane_id);
    setting_mask[ADDR_CALO_LANE_ID/4] = 32'h0000_000F;
    setting_word[ADDR_TRACK_LANE_ID/4] = APB_DATA_W'(ctrl_track_lane_id);
    setting_mask[ADDR_TRACK_LANE_ID/4] = 32'h0000_000F;
    setting_word[ADDR_OUT_LANE_ID/4] = APB_DATA_W'(ctrl_front_cfg.out_lane_id);
    setting_mask[ADDR_OUT_LANE_ID/4] = 32'h0000_000F;
    setting_word[ADDR_DZ_MAX/4] = APB_DATA_W'(ctrl_front_cfg.dz_max);
    setting_mask[ADDR_DZ_MAX/4] = 32'h0000_03FF;
    setting_word[ADDR_QUALITY_MIN/4] = APB_DATA_W'(ctrl_front_cfg.quality_min);
    setting_mask[ADDR_QUALITY_MIN/4] = 32'h0000_0007;
    setting_word[ADDR_R_EM2/4] = APB_DATA_W'(ctrl_front_cfg.r_em2);
    setting_mask[ADDR_R_EM2/4] = 32'h0000_1FFF;
    setting_word[ADDR_R_HAD2/4] = APB_DATA_W'(ctrl_front_cfg.r_had2);
    setting_mask[ADDR_R_HAD2/4] = 32'h0000_1FFF;
    setting_word[ADDR_R0_2/4] = APB_DATA_W'(ctrl_front_cfg.r0_2);
    setting_mask[ADDR_R0_2/4] = 32'h0000_1FFF;
    setting_word[ADDR_RMIN2/4] = APB_DATA_W'(ctrl_front_cfg.rmin2);
    setting_mask[ADDR_RMIN2/4] = 32'h0000_1FFF;
    setting_word[ADDR_TRACK_PT_MAX/4] = APB_DATA_W'(ctrl_front_cfg.track_pt_max);
    setting_mask[ADDR_TRACK_PT_MAX/4] = 32'h0000_FFFF;
    setting_word[ADDR_ELE_TOL_SHIFT/4] = APB_DATA_W'(ctrl_front_cfg.ele_tol_shift);
    setting_mask[ADDR_ELE_TOL_SHIFT/4] = 32'h0000_001F;
    setting_word[ADDR_PHOTON_PT_MIN/4] = APB_DATA_W'(ctrl_front_cfg.photon_pt_min);
    setting_mask[ADDR_PHOTON_PT_MIN/4] = 32'h001F_FFFF;
    setting_word[ADDR_NEUTRAL_PT_MIN/4] = APB_DATA_W'(ctrl_front_cfg.neutral_pt_min);
    setting_mask[ADDR_NEUTRAL_PT_MIN/4] = 32'h001F_FFFF;
    setting_word[ADDR_OUT_PT_MIN/4] = APB_DATA_W'(ctrl_front_cfg.out_pt_min);
    setting_mask[ADDR_OUT_PT_MIN/4] = 32'h001F_FFFF;
    setting_word[ADDR_ALPHA_ZERO_PHOTON/4] = APB_DATA_W'(ctrl_front_cfg.alpha_zero_photon);
    setting_mask[ADDR_ALPHA_ZERO_PHOTON/4] = 32'h0000_00FF;
    setting_word[ADDR_SLOPE_PHOTON/4] = APB_DATA_W'(ctrl_front_cfg.slope_photon);
    setting_mask[ADDR_SLOPE_PHOTON/4] = 32'h0000_00FF;
    setting_word[ADDR_ALPHA_ZERO_NEUTRAL/4] = APB_DATA_W'(ctrl_front_cfg.alpha_zero_neutral);
    setting_mask[ADDR_ALPHA_ZERO_NEUTRAL/4] = 32'h0000_00FF;
    setting_word[ADDR_SLOPE_NEUTRAL/4] = APB_DATA_W'(ctrl_front_cfg.slope_neutral);
    setting_mask[ADDR_SLOPE_NEUTRAL/4] = 32'h0000_00FF;
  end

  assign writable   = listed && word <= WORD_W'(LAST_SETTING_WORD) && |setting_mask[word];
  assign write_mask = writable ? setting_mask[word] : '0;

  // value that a read of paddr must return when this cycle is its setup
  always_comb begin
    read_expect = '0;
    if (listed && !pwrite) begin
      if (word >= WORD_W'(FIRST_COUNTER_WORD)) begin
        read_expect = APB_DATA_W'(count_value[word-WORD_W'(FIRST_COUNTER_WORD)]);
      end else if (paddr == ADDR_ID) begin
        read_expect = ID_VALUE;
      end else if (paddr == ADDR_BUILD) begin
        read_expect = {8'h00, 8'(TRACK_WAIT + LATENCY_EXTRA), 12'h000, 4'(TRACK_WAIT)};
      end else if (paddr == ADDR_STATUS) begin
        read_expect = {
          23'h0,
          front_ctrl_turn,
          front_ctrl_slot_status[1].used,
          front_ctrl_slot_status[1].good,
          front_ctrl_slot_status[1].state,
          front_ctrl_slot_status[0].used,
          front_ctrl_slot_status[0].good,
          front_ctrl_slot_status[0].state
        };
      end else begin
        read_expect = setting_word[word];
      end
    end
  end

  // reset
  // The first edge is left out, because a simulator whose resets act on edges applies a reset
  // that is low from time zero only there.
  a_ready_low_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !pready);

  a_open_transfer_after_reset :
  assert property (@(posedge clk) !rst_n ##1 (rst_n && psel) ##1 rst_n |-> pready);

  // apb responses
  a_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> apb_access);

  a_error_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> pready);

  a_ready_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> $past(psel) && !$past(pready));

  a_error_when_unlisted :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> pslverr == !listed);

  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pwrite |-> prdata == '0);

  a_read_setup_value :
  assert property (@(posedge clk) disable iff (!rst_n) pready && !pwrite |-> prdata == $past(
      read_expect
  ));

  // register writes
  a_write_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_done && pwrite && writable |=> setting_word[$past(
      word
  )] == ($past(
      pwdata
  ) & $past(
      write_mask
  )));

  for (genvar index = 0; index <= LAST_SETTING_WORD; index++) begin : g_setting
    a_kept_unless_written :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(apb_done && pwrite && writable && word == WORD_W'(index)) |=> $stable(
        setting_word[index]
    ));
  end

  a_clear_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_counters_clear == (apb_done && pwrite && paddr == ADDR_CTRL &&
      pwdata[CTRL_COUNT_CLEAR_BIT]));

  // counters, in address order, saturating, and counted after a clear of the same cycle
  assign count_value = {
    COUNT_W'(counters_apb_no_vertex),
    COUNT_W'(counters_apb_fake_tracks),
    COUNT_W'(counters_apb_track_unused),
    COUNT_W'(counters_apb_track_dropped),
    COUNT_W'(counters_apb_track_missing),
    COUNT_W'(counters_apb_track_lost),
    COUNT_W'(counters_apb_track_strays),
    COUNT_W'(counters_apb_track_framing_err),
    COUNT_W'(counters_apb_track_crc_err),
    COUNT_W'(counters_apb_calo_upstream_err),
    COUNT_W'(counters_apb_calo_lost),
    COUNT_W'(counters_apb_calo_strays),
    COUNT_W'(counters_apb_calo_framing_err),
    COUNT_W'(counters_apb_calo_crc_err),
    COUNT_W'(counters_apb_frames_out),
    COUNT_W'(counters_apb_track_frames_in),
    COUNT_W'(counters_apb_calo_frames_in)
  };

  assign count_max = {
    COUNT_W'({EVENT_COUNT_W{1'b1}}),
    COUNT_W'({FAKE_COUNT_W{1'b1}}),
    {12{COUNT_W'({EVENT_COUNT_W{1'b1}})}},
    {3{COUNT_W'({FRAME_COUNT_W{1'b1}})}}
  };

  assign count_event = {
    front_ctrl_pass_events.no_vertex,
    core_ctrl_fake_r6,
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
    calo_rx_events.crc_error,
    framer_ctrl_frame_out,
    track_rx_events.frame_in,
    calo_rx_events.frame_in
  };

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    logic [COUNT_W-1:0] count_sum;

    assign count_sum = count_value[counter] + COUNT_W'(count_event[counter]);
    assign count_next[counter] = apb_counters_clear ? COUNT_W'(count_event[counter]) :
        count_sum > count_max[counter] ? count_max[counter] : count_sum;

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count_value[counter] == $past(
        count_next[counter]
    ));

    a_count_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_value[counter] == count_max[counter] && !apb_counters_clear
        |=> count_value[counter] == count_max[counter]);

    a_clear_and_event :
    assert property (@(posedge clk) disable iff (!rst_n)
        apb_counters_clear && count_event[counter] |=> count_value[counter] == COUNT_W'(1));

    a_clear_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        apb_counters_clear && !count_event[counter] |=> count_value[counter] == '0);
  end

endmodule

bind wv_pf_ctrl wv_pf_ctrl_checker #(
    .TRACK_WAIT(TRACK_WAIT)
) u_ctrl_checker (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .psel                          (psel),
    .penable                       (penable),
    .pwrite                        (pwrite),
    .paddr                         (paddr),
    .pwdata                        (pwdata),
    .prdata                        (prdata),
    .pready                        (pready),
    .pslverr                       (pslverr),
    .apb_counters_clear            (apb_counters_clear),
    .calo_rx_events                (calo_rx_events),
    .track_rx_events               (track_rx_events),
    .front_ctrl_calo_events        (front_ctrl_calo_events),
    .front_ctrl_slot_events        (front_ctrl_slot_events),
    .front_ctrl_pass_events        (front_ctrl_pass_events),
    .front_ctrl_slot_status        (front_ctrl_slot_status),
    .front_ctrl_turn               (front_ctrl_turn),
    .core_ctrl_fake_r6             (core_ctrl_fake_r6),
    .framer_ctrl_frame_out         (framer_ctrl_frame_out),
    .ctrl_front_cfg                (ctrl_front_cfg),
    .ctrl_calo_lane_id             (ctrl_calo_lane_id),
    .ctrl_track_lane_id            (ctrl_track_lane_id),
    .counters_apb_calo_frames_in   (counters_apb_calo_frames_in),
    .counters_apb_track_frames_in  (counters_apb_track_frames_in),
    .counters_apb_frames_out       (counters_apb_frames_out),
    .counters_apb_calo_crc_err     (counters_apb_calo_crc_err),
    .counters_apb_calo_framing_err (counters_apb_calo_framing_err),
    .counters_apb_calo_strays      (counters_apb_calo_strays),
    .counters_apb_calo_lost        (counters_apb_calo_lost),
    .counters_apb_calo_upstream_err(counters_apb_calo_upstream_err),
    .counters_apb_track_crc_err    (counters_apb_track_crc_err),
    .counters_apb_track_framing_err(counters_apb_track_framing_err),
    .counters_apb_track_strays     (counters_apb_track_strays),
    .counters_apb_track_lost       (counters_apb_track_lost),
    .counters_apb_track_missing    (counters_apb_track_missing),
    .counters_apb_track_dropped    (counters_apb_track_dropped),
    .counters_apb_track_unused     (counters_apb_track_unused),
    .counters_apb_fake_tracks      (counters_apb_fake_tracks),
    .counters_apb_no_vertex        (counters_apb_no_vertex)
);
