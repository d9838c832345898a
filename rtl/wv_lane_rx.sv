module wv_lane_rx
  import wv_pkg::*;
#(
    parameter  logic        [SIDEBAND_W-1:0] LANE  = '0,
    parameter  int unsigned                  DEPTH = 9,
    parameter  int unsigned                  AGE_W = 4,
    parameter  int unsigned                  END_W = 6,
    localparam int unsigned                  PTR_W = $clog2(DEPTH) + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rx_valid,
    input logic [    DATA_W-1:0] rx_data,
    input logic [SIDEBAND_W-1:0] rx_sideband,

    output logic              lane_align_frame_good_s2,
    output logic              lane_align_break_s2,
    output logic [TICK_W-1:0] lane_align_head_tick_s2,
    output logic [TICK_W-1:0] lane_align_end_tick_s2,
    output logic [ END_W-1:0] lane_align_end_age_s2,
    output logic              lane_align_run_full_s2,
    output logic              lane_align_zero_s1,
    output logic [ AGE_W-1:0] lane_align_zero_age_s2,

    input logic             align_lane_read_s2,
    input logic [ROW_W-1:0] align_lane_row_s2,
    input logic             align_lane_join_s2,

    output lane_word_t              lane_out_word_s2,
    output logic                    lane_align_word_bad_s2,
    output logic                    lane_align_word_fail_s2,
    output logic                    lane_align_lap_fail_s2,
    output logic       [TICK_W-1:0] lane_align_tick_s2,
    output logic                    lane_align_id_bad_s2,
    output logic                    lane_align_crc_bad_s2,
    output logic       [ PTR_W-1:0] lane_align_fill_s2,

    output logic             lane_fifo_push_s1,
    output logic [PTR_W-1:0] lane_fifo_waddr_s1,
    output logic [PTR_W-1:0] lane_fifo_raddr_s2
);

  localparam logic [AGE_W-1:0] AGE_NONE = '1;
  localparam int unsigned HISTORY_W = CRC_W - SIDEBAND_W;
  localparam int unsigned TICK_WORDS = TICK_W / SIDEBAND_W;
  localparam logic [ROW_W-1:0] TICK_LAST_ROW = ROW_W'(SB_TICK_FIRST + TICK_WORDS - 1);
  localparam logic [ROW_W-1:0] LANE_ID_ROW = ROW_W'(SB_LANE_ID);
  localparam logic [ROW_W-1:0] CRC_FIRST_ROW = ROW_W'(SB_CRC_FIRST);
  localparam logic [ROW_W-1:0] LAST_ROW = '1;
  localparam int unsigned RUN_W = $clog2(NUM_ROWS + 1);
  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(NUM_ROWS);
  localparam logic [END_W-1:0] END_NONE = '1;
  localparam logic [END_W-1:0] END_NEXT = END_W'(NUM_ROWS - 1);

  logic                        valid_s1;
  lane_word_t                  word_s1;
  logic       [     ROW_W-1:0] index_s1;

  logic       [     CRC_W-1:0] crc_run_s1;
  logic       [     CRC_W-1:0] crc_base_s1;
  logic       [     CRC_W-1:0] crc_next_s1;
  logic       [SIDEBAND_W-1:0] crc_nibble_s1;
  logic       [     ROW_W-1:0] crc_position_s1;
  logic       [     ROW_W-1:0] crc_last_position_s1;
  logic       [ HISTORY_W-1:0] sideband_history_s1;
  logic                        crc_match_s1;

  logic                        in_frame_s1;
  logic                        zero_allowed_s1;
  logic       [     ROW_W-1:0] expect_s1;
  logic                        in_order_s1;
  logic                        frame_end_s1;
  logic                        order_ok_s1;
  logic                        lane_id_ok_s1;
  logic                        zero_s1;
  logic                        tick_follows_s2;
  logic       [     RUN_W-1:0] run_s2;

  logic       [     PTR_W-1:0] fifo_wptr_s1;
  logic       [     PTR_W-1:0] zero_ptr_s2;
  lane_word_t                  fifo_word_s2;
  logic                        fifo_crc_ok_s2;
  logic                        fifo_lap_ok_s2;
  logic       [     ROW_W-1:0] read_index_s2;

  // input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= rx_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_valid) begin
      word_s1.data     <= rx_data;
      word_s1.sideband <= rx_sideband;
    end
  end

  assign index_s1 = word_s1.data[DATA_W-1-:ROW_W];

  // crc over the frame
  // The sideband nibble enters by the word's place after the newest word 0, not by its index,
  // so a corrupted index changes only its own data bits in the crc.
  assign crc_position_s1 = (index_s1 == '0) ? '0 :
      (crc_last_position_s1 == LAST_ROW) ? LAST_ROW : crc_last_position_s1 + ROW_W'(1);
  assign crc_base_s1 = (index_s1 == '0) ? CRC_INIT : crc_run_s1;
  assign crc_nibble_s1 = (crc_position_s1 < CRC_FIRST_ROW) ? word_s1.sideband : '0;
  assign crc_next_s1 = wv_crc_pkg::crc32_step(crc_base_s1, {word_s1.data, crc_nibble_s1});
  assign crc_match_s1 = crc_next_s1 == {sideband_history_s1, word_s1.sideband};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_last_position_s1 <= LAST_ROW;
    end else if (valid_s1) begin
      crc_last_position_s1 <= crc_position_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      crc_run_s1          <= crc_next_s1;
      sideband_history_s1 <= {sideband_history_s1[HISTORY_W-SIDEBAND_W-1:0], word_s1.sideband};
    end
  end

  // frame checker
  assign in_order_s1  = in_frame_s1 && (index_s1 == expect_s1);
  assign frame_end_s1 = valid_s1 && in_order_s1 && (index_s1 == LAST_ROW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_s1 <= 1'b0;
      expect_s1   <= '0;
    end else if (valid_s1) begin
      in_frame_s1 <= (index_s1 == '0) || (in_order_s1 && (index_s1 != LAST_ROW));
      expect_s1   <= index_s1 + ROW_W'(1);
    end
  end

  // tick number of the newest frame, held until word 3 of the next one
  always_ff @(posedge clk) begin
    if (valid_s1 && in_order_s1 && (index_s1 == TICK_LAST_ROW)) begin
      lane_align_head_tick_s2 <= {sideband_history_s1[TICK_W-SIDEBAND_W-1:0], word_s1.sideband};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1 && in_order_s1 && (index_s1 == LANE_ID_ROW)) begin
      lane_id_ok_s1 <= word_s1.sideband == LANE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_align_frame_good_s2 <= 1'b0;
    end else begin
      lane_align_frame_good_s2 <= frame_end_s1 && crc_match_s1 && lane_id_ok_s1;
    end
  end

  // breaks of the word order, bad frames included
  // A word 0 is in order after a word 15, a break or reset, which includes a word 0 that was
  // itself a break, so in_frame_s1 alone cannot tell.
  assign order_ok_s1 = (index_s1 == '0) ? zero_allowed_s1 : in_order_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_allowed_s1 <= 1'b1;
    end else if (valid_s1) begin
      zero_allowed_s1 <= !order_ok_s1 || (index_s1 == LAST_ROW);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_align_break_s2 <= 1'b0;
    end else begin
      lane_align_break_s2 <= valid_s1 &&
          (!order_ok_s1 || (frame_end_s1 && !(crc_match_s1 && lane_id_ok_s1)));
    end
  end

  // newest good frame, one cycle after its event, and the run of good frames in a row
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tick_follows_s2 <= lane_align_head_tick_s2 == (lane_align_end_tick_s2 + TICK_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (lane_align_frame_good_s2) begin
      lane_align_end_tick_s2 <= lane_align_head_tick_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_align_end_age_s2 <= END_NONE;
    end else if (lane_align_frame_good_s2) begin
      lane_align_end_age_s2 <= '0;
    end else if (lane_align_end_age_s2 != END_NONE) begin
      lane_align_end_age_s2 <= lane_align_end_age_s2 + END_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_s2 <= '0;
    end else if (lane_align_frame_good_s2) begin
      if ((lane_align_end_age_s2 == END_NEXT) && tick_follows_s2) begin
        run_s2 <= (run_s2 == RUN_FULL) ? RUN_FULL : run_s2 + RUN_W'(1);
      end else begin
        run_s2 <= RUN_W'(1);
      end
    end else if (lane_align_break_s2) begin
      run_s2 <= '0;
    end
  end

  assign lane_align_run_full_s2 = run_s2 == RUN_FULL;

  // newest word 0 in order, so an index corrupted to 0 is never a read position
  assign zero_s1 = valid_s1 && (index_s1 == '0) && zero_allowed_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_align_zero_age_s2 <= AGE_NONE;
    end else if (zero_s1) begin
      lane_align_zero_age_s2 <= '0;
    end else if (lane_align_zero_age_s2 != AGE_NONE) begin
      lane_align_zero_age_s2 <= lane_align_zero_age_s2 + AGE_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_ptr_s2 <= '0;
    end else if (zero_s1) begin
      zero_ptr_s2 <= fifo_wptr_s1;
    end
  end

  // deskew fifo
  wv_deskew_fifo #(
      .DEPTH(DEPTH)
  ) u_deskew_fifo (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lane_fifo_push_s1    (valid_s1),
      .lane_fifo_word_s1    (word_s1),
      .lane_fifo_crc_ok_s1  (crc_match_s1),
      .fifo_lane_wptr_s1    (fifo_wptr_s1),
      .lane_fifo_pop_s2     (align_lane_read_s2),
      .lane_fifo_load_s2    (align_lane_join_s2),
      .lane_fifo_load_ptr_s2(zero_ptr_s2),
      .fifo_lane_rptr_s2    (lane_fifo_raddr_s2),
      .fifo_lane_word_s2    (fifo_word_s2),
      .fifo_lane_crc_ok_s2  (fifo_crc_ok_s2),
      .fifo_lane_lap_ok_s2  (fifo_lap_ok_s2),
      .fifo_lane_fill_s2    (lane_align_fill_s2)
  );

  assign lane_fifo_push_s1      = valid_s1;
  assign lane_align_zero_s1     = zero_s1;
  assign lane_fifo_waddr_s1     = fifo_wptr_s1;

  // read-side checks
  assign read_index_s2          = fifo_word_s2.data[DATA_W-1-:ROW_W];
  assign lane_align_word_bad_s2 = !(fifo_lap_ok_s2 && (read_index_s2 == align_lane_row_s2));
  assign lane_align_crc_bad_s2  = !fifo_crc_ok_s2;
  assign lane_out_word_s2       = fifo_word_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_align_word_fail_s2 <= 1'b0;
      lane_align_lap_fail_s2  <= 1'b0;
    end else if (align_lane_read_s2) begin
      lane_align_word_fail_s2 <= lane_align_word_bad_s2 ||
          (lane_align_word_fail_s2 && (align_lane_row_s2 != '0));
      lane_align_lap_fail_s2 <= !fifo_lap_ok_s2 ||
          (lane_align_lap_fail_s2 && (align_lane_row_s2 != '0));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_align_id_bad_s2 <= 1'b0;
    end else if (align_lane_read_s2 && (align_lane_row_s2 == LANE_ID_ROW)) begin
      lane_align_id_bad_s2 <= fifo_word_s2.sideband != LANE;
    end
  end

  always_ff @(posedge clk) begin
    if (align_lane_read_s2 && (align_lane_row_s2 <= TICK_LAST_ROW)) begin
      lane_align_tick_s2 <= {lane_align_tick_s2[TICK_W-SIDEBAND_W-1:0], fifo_word_s2.sideband};
    end
  end

endmodule
