module wv_pf_ctrl
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_bdt_pkg::rx_events_t;
  import wv_pf_pkg::*;
#(
    parameter int unsigned TRACK_WAIT = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic         [     APB_ADDR_W-1:0] paddr,
    input  logic         [     APB_DATA_W-1:0] pwdata,
    output logic         [     APB_DATA_W-1:0] prdata,
    output logic                               pready,
    output logic                               pslverr,
    input  rx_events_t                         calo_rx_events,
    input  rx_events_t                         track_rx_events,
    input  calo_events_t                       front_ctrl_calo_events,
    input  slot_events_t                       front_ctrl_slot_events,
    input  pass_events_t                       front_ctrl_pass_events,
    input  slot_status_t [NUM_TRACK_SLOTS-1:0] front_ctrl_slot_status,
    input  logic                               front_ctrl_turn,
    input  logic                               core_ctrl_fake_r6,
    input  logic                               framer_ctrl_frame_out,
    output pass_cfg_t                          ctrl_front_cfg,
    output logic         [     SIDEBAND_W-1:0] ctrl_calo_lane_id,
    output logic         [     SIDEBAND_W-1:0] ctrl_track_lane_id
);

  // BUILD value
  localparam int unsigned BUILD_LATENCY_W = 8;
  localparam int unsigned BUILD_LATENCY = latency(TRACK_WAIT);
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE =
      (APB_DATA_W'(TRACK_WAIT_W'(TRACK_WAIT)) << BUILD_TRACK_WAIT_LSB) |
      (APB_DATA_W'(BUILD_LATENCY_W'(BUILD_LATENCY)) << BUILD_LATENCY_LSB);

  // settings after reset
  localparam pass_cfg_t CFG_RESET = '{
      puppi_en: PUPPI_EN_RESET,
      out_lane_id: OUT_LANE_ID_RESET,
      dz_max: DZ_MAX_RESET,
      quality_min: QUALITY_MIN_RESET,
      r_em2: R_EM2_RESET,
      r_had2: R_HAD2_RESET,
      r0_2: R0_2_RESET,
      rmin2: RMIN2_RESET,
      track_pt_max: TRACK_PT_MAX_RESET,
      ele_tol_shift: ELE_TOL_SHIFT_RESET,
      photon_pt_min: PHOTON_PT_MIN_RESET,
      neutral_pt_min: NEUTRAL_PT_MIN_RESET,
      out_pt_min: OUT_PT_MIN_RESET,
      alpha_zero_photon: ALPHA_ZERO_RESET,
      slope_photon: SLOPE_RESET,
      alpha_zero_neutral: ALPHA_ZERO_RESET,
      slope_neutral: SLOPE_RESET
  };

  typedef struct packed {
    logic ctrl;
    logic calo_lane_id;
    logic track_lane_id;
    logic out_lane_id;
    logic dz_max;
    logic quality_min;
    logic r_em2;
    logic r_had2;
    logic r0_2;
    logic rmin2;
    logic track_pt_max;
    logic ele_tol_shift;
    logic photon_pt_min;
    logic neutral_pt_min;
    logic out_pt_min;
    logic alpha_zero_photon;
    logic slope_photon;
    logic alpha_zero_neutral;
    logic slope_neutral;
  } write_select_t;

  logic                                      apb_accept_s0;
  logic                                      apb_listed_s0;
  write_select_t                             apb_select_s0;
  logic          [           APB_DATA_W-1:0] apb_status_s0;
  logic          [           APB_DATA_W-1:0] apb_register_rdata_s0;

  logic                                      apb_accepted_s1;
  write_select_t                             apb_write_select_s1;
  logic          [           APB_DATA_W-1:0] apb_rdata_s1;

  logic                                      apb_access_done;
  logic                                      apb_write_fire;
  logic                                      apb_counters_clear;
  logic          [APB_DATA_W-1:NEUTRAL_PT_W] pwdata_unused;

  logic          [        FRAME_COUNT_W-1:0] counters_apb_calo_frames_in;
  logic          [        FRAME_COUNT_W-1:0] counters_apb_track_frames_in;
  logic          [        FRAME_COUNT_W-1:0] counters_apb_frames_out;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_calo_crc_err;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_calo_framing_err;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_calo_strays;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_calo_lost;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_calo_upstream_err;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_track_crc_err;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_track_framing_err;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_track_strays;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_track_lost;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_track_missing;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_track_dropped;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_track_unused;
  logic          [         FAKE_COUNT_W-1:0] counters_apb_fake_tracks;
  logic          [        EVENT_COUNT_W-1:0] counters_apb_no_vertex;

  // STATUS fields
  always_comb begin
    apb_status_s0 = '0;
    for (int slot = 0; slot < NUM_TRACK_SLOTS; slot++) begin
      apb_status_s0[slot*STATUS_SLOT_W+:STATUS_SLOT_W] = {
        front_ctrl_slot_status[slot].used,
        front_ctrl_slot_status[slot].good,
        front_ctrl_slot_status[slot].state
      };
    end
    apb_status_s0[STATUS_TURN_BIT] = front_ctrl_turn;
  end

  // address decode and read mux in the setup cycle
  // An unaligned address matches no register, so it takes the error arm with the unlisted ones.
  always_comb begin
    apb_listed_s0 = 1'b1;
    apb_select_s0 = '0;
    apb_register_rdata_s0 = '0;
    case (paddr)
      ADDR_ID: apb_register_rdata_s0 = ID_VALUE;
      ADDR_BUILD: apb_register_rdata_s0 = BUILD_VALUE;
      ADDR_CTRL: begin
        apb_select_s0.ctrl = 1'b1;
        apb_register_rdata_s0[CTRL_PUPPI_EN_BIT] = ctrl_front_cfg.puppi_en;
      end
      ADDR_STATUS: apb_register_rdata_s0 = apb_status_s0;
      ADDR_CALO_LANE_ID: begin
        apb_select_s0.calo_lane_id = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_calo_lane_id);
      end
      ADDR_TRACK_LANE_ID: begin
        apb_select_s0.track_lane_id = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_track_lane_id);
      end
      ADDR_OUT_LANE_ID: begin
        apb_select_s0.out_lane_id = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.out_lane_id);
      end
      ADDR_DZ_MAX: begin
        apb_select_s0.dz_max  = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.dz_max);
      end
      ADDR_QUALITY_MIN: begin
        apb_select_s0.quality_min = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.quality_min);
      end
      ADDR_R_EM2: begin
        apb_select_s0.r_em2   = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.r_em2);
      end
      ADDR_R_HAD2: begin
        apb_select_s0.r_had2  = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.r_had2);
      end
      ADDR_R0_2: begin
        apb_select_s0.r0_2 = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.r0_2);
      end
      ADDR_RMIN2: begin
        apb_select_s0.rmin2   = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.rmin2);
      end
      ADDR_TRACK_PT_MAX: begin
        apb_select_s0.track_pt_max = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.track_pt_max);
      end
      ADDR_ELE_TOL_SHIFT: begin
        apb_select_s0.ele_tol_shift = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.ele_tol_shift);
      end
      ADDR_PHOTON_PT_MIN: begin
        apb_select_s0.photon_pt_min = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.photon_pt_min);
      end
      ADDR_NEUTRAL_PT_MIN: begin
        apb_select_s0.neutral_pt_min = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.neutral_pt_min);
      end
      ADDR_OUT_PT_MIN: begin
        apb_select_s0.out_pt_min = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.out_pt_min);
      end
      ADDR_ALPHA_ZERO_PHOTON: begin
        apb_select_s0.alpha_zero_photon = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.alpha_zero_photon);
      end
      ADDR_SLOPE_PHOTON: begin
        apb_select_s0.slope_photon = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.slope_photon);
      end
      ADDR_ALPHA_ZERO_NEUTRAL: begin
        apb_select_s0.alpha_zero_neutral = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.alpha_zero_neutral);
      end
      ADDR_SLOPE_NEUTRAL: begin
        apb_select_s0.slope_neutral = 1'b1;
        apb_register_rdata_s0 = APB_DATA_W'(ctrl_front_cfg.slope_neutral);
      end
      ADDR_CALO_FRAMES_IN: apb_register_rdata_s0 = counters_apb_calo_frames_in;
      ADDR_TRACK_FRAMES_IN: apb_register_rdata_s0 = counters_apb_track_frames_in;
      ADDR_FRAMES_OUT: apb_register_rdata_s0 = counters_apb_frames_out;
      ADDR_CALO_CRC_ERR: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_calo_crc_err);
      ADDR_CALO_FRAMING_ERR: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_calo_framing_err);
      ADDR_CALO_STRAYS: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_calo_strays);
      ADDR_CALO_LOST: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_calo_lost);
      ADDR_CALO_UPSTREAM_ERR: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_calo_upstream_err);
      ADDR_TRACK_CRC_ERR: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_track_crc_err);
      ADDR_TRACK_FRAMING_ERR: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_track_framing_err);
      ADDR_TRACK_STRAYS: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_track_strays);
      ADDR_TRACK_LOST: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_track_lost);
      ADDR_TRACK_MISSING: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_track_missing);
      ADDR_TRACK_DROPPED: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_track_dropped);
      ADDR_TRACK_UNUSED: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_track_unused);
      ADDR_FAKE_TRACKS: apb_register_rdata_s0 = counters_apb_fake_tracks;
      ADDR_NO_VERTEX: apb_register_rdata_s0 = APB_DATA_W'(counters_apb_no_vertex);
      default: apb_listed_s0 = 1'b0;
    endcase
  end

  // transfer handshake
  // A transfer that was open when reset ended takes its next cycle as the setup.
  assign apb_accept_s0   = psel && !apb_accepted_s1;
  assign apb_access_done = psel && penable && pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_accepted_s1 <= 1'b0;
      pslverr         <= 1'b0;
    end else if (apb_accept_s0) begin
      apb_accepted_s1 <= 1'b1;
      pslverr         <= !apb_listed_s0;
    end else if (!psel || apb_access_done) begin
      apb_accepted_s1 <= 1'b0;
      pslverr         <= 1'b0;
    end
  end

  assign pready = apb_accepted_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_write_select_s1 <= '0;
    end else if (apb_accept_s0) begin
      apb_write_select_s1 <= pwrite ? apb_select_s0 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_accept_s0) begin
      apb_rdata_s1 <= pwrite ? '0 : apb_register_rdata_s0;
    end
  end

  assign prdata = apb_rdata_s1;

  // write strobes in the access cycle
  assign apb_write_fire = apb_access_done && pwrite;
  assign apb_counters_clear = apb_write_fire && apb_write_select_s1.ctrl &&
      pwdata[CTRL_COUNT_CLEAR_BIT];
  assign pwdata_unused = pwdata[APB_DATA_W-1:NEUTRAL_PT_W];

  // lane IDs of the receivers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_calo_lane_id <= CALO_LANE_ID_RESET;
    end else if (apb_write_fire && apb_write_select_s1.calo_lane_id) begin
      ctrl_calo_lane_id <= pwdata[SIDEBAND_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_track_lane_id <= TRACK_LANE_ID_RESET;
    end else if (apb_write_fire && apb_write_select_s1.track_lane_id) begin
      ctrl_track_lane_id <= pwdata[SIDEBAND_W-1:0];
    end
  end

  // settings of the passes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_front_cfg <= CFG_RESET;
    end else if (apb_write_fire) begin
      if (apb_write_select_s1.ctrl) begin
        ctrl_front_cfg.puppi_en <= pwdata[CTRL_PUPPI_EN_BIT];
      end
      if (apb_write_select_s1.out_lane_id) begin
        ctrl_front_cfg.out_lane_id <= pwdata[SIDEBAND_W-1:0];
      end
      if (apb_write_select_s1.dz_max) begin
        ctrl_front_cfg.dz_max <= pwdata[DZ_W-1:0];
      end
      if (apb_write_select_s1.quality_min) begin
        ctrl_front_cfg.quality_min <= pwdata[QUALITY_W-1:0];
      end
      if (apb_write_select_s1.r_em2) begin
        ctrl_front_cfg.r_em2 <= pwdata[DR2_W-1:0];
      end
      if (apb_write_select_s1.r_had2) begin
        ctrl_front_cfg.r_had2 <= pwdata[DR2_W-1:0];
      end
      if (apb_write_select_s1.r0_2) begin
        ctrl_front_cfg.r0_2 <= pwdata[DR2_W-1:0];
      end
      if (apb_write_select_s1.rmin2) begin
        ctrl_front_cfg.rmin2 <= pwdata[DR2_W-1:0];
      end
      if (apb_write_select_s1.track_pt_max) begin
        ctrl_front_cfg.track_pt_max <= pwdata[PT_W-1:0];
      end
      if (apb_write_select_s1.ele_tol_shift) begin
        ctrl_front_cfg.ele_tol_shift <= pwdata[ELE_TOL_W-1:0];
      end
      if (apb_write_select_s1.photon_pt_min) begin
        ctrl_front_cfg.photon_pt_min <= pwdata[NEUTRAL_PT_W-1:0];
      end
      if (apb_write_select_s1.neutral_pt_min) begin
        ctrl_front_cfg.neutral_pt_min <= pwdata[NEUTRAL_PT_W-1:0];
      end
      if (apb_write_select_s1.out_pt_min) begin
        ctrl_front_cfg.out_pt_min <= pwdata[NEUTRAL_PT_W-1:0];
      end
      if (apb_write_select_s1.alpha_zero_photon) begin
        ctrl_front_cfg.alpha_zero_photon <= pwdata[CODE_W-1:0];
      end
      if (apb_write_select_s1.slope_photon) begin
        ctrl_front_cfg.slope_photon <= pwdata[SLOPE_W-1:0];
      end
      if (apb_write_select_s1.alpha_zero_neutral) begin
        ctrl_front_cfg.alpha_zero_neutral <= pwdata[CODE_W-1:0];
      end
      if (apb_write_select_s1.slope_neutral) begin
        ctrl_front_cfg.slope_neutral <= pwdata[SLOPE_W-1:0];
      end
    end
  end

  // counters
  wv_pf_counters u_counters (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .apb_counters_clear            (apb_counters_clear),
      .calo_rx_events                (calo_rx_events),
      .track_rx_events               (track_rx_events),
      .front_ctrl_calo_events        (front_ctrl_calo_events),
      .front_ctrl_slot_events        (front_ctrl_slot_events),
      .front_ctrl_pass_events        (front_ctrl_pass_events),
      .core_ctrl_fake_r6             (core_ctrl_fake_r6),
      .framer_ctrl_frame_out         (framer_ctrl_frame_out),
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

endmodule
