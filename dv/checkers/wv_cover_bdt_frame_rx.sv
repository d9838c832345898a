module wv_cover_bdt_frame_rx
  import wv_bdt_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rx_valid,
    input logic       [POSITION_W-1:0] index_x0,
    input logic                        running_x0,
    input logic       [POSITION_W-1:0] expect_x0,
    input logic       [POSITION_W-1:0] start_max_index_x0,
    input logic                        start_x0,
    input logic                        stray_x0,
    input logic                        lost_x0,
    input logic                        in_frame_x1,
    input logic                        first_x1,
    input logic       [POSITION_W-1:0] position_x1,
    input frame_end_t                  rx_framer_end_x1
);

  localparam logic [POSITION_W-1:0] LAST_POSITION = '1;
  localparam logic [POSITION_W-1:0] HT_POSITION = POSITION_W'(2);

  logic frame_good;

  assign frame_good = rx_framer_end_x1.valid && !rx_framer_end_x1.crc_error &&
      !rx_framer_end_x1.framing_error && !rx_framer_end_x1.lane_id_error;

  // frame starts
  c_start_word0 :
  cover property (@(posedge clk) disable iff (!rst_n) start_x0 && index_x0 == '0);

  c_start_right_after_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_x0 && index_x0 == '0 && start_max_index_x0 == '0);

  c_back_dated_by_one :
  cover property (@(posedge clk) disable iff (!rst_n) start_x0 && index_x0 == POSITION_W'(1));

  c_back_dated_inner :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_x0 && index_x0 > POSITION_W'(1) && index_x0 < LAST_POSITION);

  c_back_dated_to_last_word :
  cover property (@(posedge clk) disable iff (!rst_n) start_x0 && index_x0 == LAST_POSITION);

  // a start back-dated to the cycle right after the previous word-15 slot
  c_back_dated_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      start_x0 && index_x0 != '0 && index_x0 == start_max_index_x0 &&
      start_max_index_x0 != LAST_POSITION);

  // strays and lost frames
  c_stray :
  cover property (@(posedge clk) disable iff (!rst_n) stray_x0);

  c_stray_one_past_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
      stray_x0 && index_x0 == start_max_index_x0 + POSITION_W'(1));

  c_lost_frame :
  cover property (@(posedge clk) disable iff (!rst_n) lost_x0);

  c_lost_frame_in_last_slot :
  cover property (@(posedge clk) disable iff (!rst_n) lost_x0 && expect_x0 == LAST_POSITION);

  // slots of a running frame
  c_gap_in_frame :
  cover property (@(posedge clk) disable iff (!rst_n) running_x0 && !rx_valid);

  c_wrong_index_in_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
      running_x0 && rx_valid && index_x0 != expect_x0 && index_x0 != '0);

  // outcomes
  c_good_frame :
  cover property (@(posedge clk) disable iff (!rst_n) frame_good);

  c_crc_error :
  cover property (@(posedge clk) disable iff (!rst_n) rx_framer_end_x1.crc_error);

  c_framing_error :
  cover property (@(posedge clk) disable iff (!rst_n) rx_framer_end_x1.framing_error);

  c_lane_id_error :
  cover property (@(posedge clk) disable iff (!rst_n) rx_framer_end_x1.lane_id_error);

  // region sums of a frame that starts after word 2
  c_sums_zeroed :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_frame_x1 && first_x1 && position_x1 > HT_POSITION);

endmodule

bind wv_bdt_frame_rx wv_cover_bdt_frame_rx u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .rx_valid          (rx_valid),
    .index_x0          (index_x0),
    .running_x0        (running_x0),
    .expect_x0         (expect_x0),
    .start_max_index_x0(start_max_index_x0),
    .start_x0          (start_x0),
    .stray_x0          (stray_x0),
    .lost_x0           (lost_x0),
    .in_frame_x1       (in_frame_x1),
    .first_x1          (first_x1),
    .position_x1       (position_x1),
    .rx_framer_end_x1  (rx_framer_end_x1)
);
