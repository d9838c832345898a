module wv_aligner
  import wv_pkg::*;
#(
    parameter  int unsigned DEPTH  = 9,
    parameter  int unsigned AGE_W  = 4,
    localparam int unsigned FILL_W = $clog2(DEPTH) + 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_LANES-1:0] ctrl_rx_lane_en,
    input logic                 ctrl_rx_realign,

    input logic [NUM_LANES-1:0]             lane_align_frame_good_s2,
    input logic [NUM_LANES-1:0]             lane_align_head_s2,
    input logic [NUM_LANES-1:0][TICK_W-1:0] lane_align_head_tick_s2,
    input logic [NUM_LANES-1:0]             lane_align_zero_s1,
    input logic [NUM_LANES-1:0][ AGE_W-1:0] lane_align_zero_age_s2,
    input logic [NUM_LANES-1:0][FILL_W-1:0] lane_align_fill_s2,
    input logic [NUM_LANES-1:0]             lane_align_word_bad_s2,
    input logic [NUM_LANES-1:0]             lane_align_word_fail_s2,
    input logic [NUM_LANES-1:0][TICK_W-1:0] lane_align_tick_s2,
    input logic [NUM_LANES-1:0]             lane_align_id_bad_s2,
    input logic [NUM_LANES-1:0]             lane_align_crc_bad_s2,

    output logic                 align_lane_read_s2,
    output logic [    ROW_W-1:0] align_lane_row_s2,
    output logic [NUM_LANES-1:0] align_lane_join_s2,

    output logic                         rx_solver_rec_valid,
    output tick_rec_t                    rx_solver_rec,
    output align_state_e                 rx_ctrl_state,
    output logic         [NUM_LANES-1:0] rx_ctrl_in_sync,
    output lane_events_t [NUM_LANES-1:0] rx_ctrl_lane_events,
    output logic                         rx_ctrl_adopt,
    output logic                         rx_ctrl_stretch
);

  localparam int unsigned TIME_W = 6;
  localparam int unsigned LATE_MAX = DEPTH - 1;
  localparam int unsigned STRETCH_W = $clog2(LATE_MAX + 1);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(DEPTH - 1);
  localparam logic [ROW_W-1:0] LATE_LAST_ROW = ROW_W'(LATE_MAX);
  localparam logic [ROW_W-1:0] LAST_ROW = '1;

  align_state_e                                      state_s2;
  align_state_e                                      state_next_s2;
  logic                                              read_s2;
  logic                                              read_next_s2;
  logic         [       ROW_W-1:0]                   row_s2;
  logic         [       ROW_W-1:0]                   row_next_s2;
  logic         [   STRETCH_W-1:0]                   stretch_left_s2;
  logic         [   STRETCH_W-1:0]                   stretch_left_next_s2;
  logic         [      TIME_W-1:0]                   collect_time_s2;
  logic                                              realign_pending_s2;
  logic                                              realign_s2;
  logic                                              run_s2;
  logic                                              first_row_s2;
  logic                                              last_row_s2;

  logic         [   NUM_LANES-1:0]                   in_sync_s2;
  logic         [   NUM_LANES-1:0]                   lane_en_s2;
  logic         [   NUM_LANES-1:0]                   join_mask_s2;
  logic         [   NUM_LANES-1:0]                   age_ok_next_s2;
  logic         [   NUM_LANES-1:0]                   join_ready_s2;
  logic         [   NUM_LANES-1:0]                   join_ready_next_s2;
  logic         [   NUM_LANES-1:0]                   searching_s2;
  logic         [   NUM_LANES-1:0]                   late_s2;
  logic         [   NUM_LANES-1:0]                   late_wait_s2;
  logic         [   NUM_LANES-1:0][   STRETCH_W-1:0] late_distance_s2;
  logic         [      TICK_W-1:0]                   tick_s2;
  logic                                              stretched_s2;

  logic                                              startup_first_s2;
  logic                                              startup_go_s2;
  logic         [   NUM_LANES-1:0]                   startup_set_s2;
  logic         [      TICK_W-1:0]                   startup_tick_s2;

  logic                                              vote_adopt_s2;
  logic         [      TICK_W-1:0]                   vote_tick_s2;
  logic         [   NUM_LANES-1:0]                   vote_tick_bad_s2;

  logic         [   NUM_LANES-1:0]                   word_fail_s2;
  logic         [   NUM_LANES-1:0]                   crc_fail_s2;
  logic         [   NUM_LANES-1:0]                   slip_s2;
  logic         [   NUM_LANES-1:0]                   lane_fail_s2;
  lane_events_t [   NUM_LANES-1:0]                   events_s2;

  logic         [   NUM_LANES-1:0]                   stay_s2;
  logic         [   NUM_LANES-1:0]                   early_s2;
  logic         [   NUM_LANES-1:0][2**STRETCH_W-1:0] stay_bound_s2;
  logic         [   NUM_LANES-1:0][2**STRETCH_W-1:0] early_bound_s2;
  logic         [2**STRETCH_W-1:0][   NUM_LANES-1:0] lane_blocks_s2;
  logic         [2**STRETCH_W-1:0]                   stretch_allowed_s2;
  logic         [2**STRETCH_W-1:0]                   late_at_s2;
  logic         [2**STRETCH_W-1:0][   NUM_LANES-1:0] late_match_s2;
  logic         [2**STRETCH_W-1:0]                   stretch_take_s2;
  logic         [2**STRETCH_W-1:0]                   stretch_top_s2;
  logic         [   NUM_LANES-1:0]                   late_candidate_s2;
  logic         [   NUM_LANES-1:0]                   late_accept_s2;
  logic         [   NUM_LANES-1:0]                   late_refuse_s2;
  logic         [   STRETCH_W-1:0]                   stretch_s2;

  assign run_s2      = state_s2 == ALIGN_RUN;
  assign last_row_s2 = read_s2 && (row_s2 == LAST_ROW);
  assign realign_s2  = realign_pending_s2 || ctrl_rx_realign;

  // start-up
  wv_align_startup #(
      .DEPTH (DEPTH),
      .TIME_W(TIME_W)
  ) u_align_startup (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .align_startup_idle_s2   (state_s2 == ALIGN_IDLE),
      .align_startup_collect_s2(state_s2 == ALIGN_COLLECT),
      .align_startup_time_s2   (collect_time_s2),
      .lane_startup_good_s2    (lane_align_frame_good_s2 & ctrl_rx_lane_en),
      .lane_startup_tick_s2    (lane_align_head_tick_s2),
      .startup_align_first_s2  (startup_first_s2),
      .startup_align_go_s2     (startup_go_s2),
      .startup_align_set_s2    (startup_set_s2),
      .startup_align_tick_s2   (startup_tick_s2)
  );

  // tick number vote
  wv_tick_vote u_tick_vote (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .align_vote_read_s2    (read_s2),
      .align_vote_row_s2     (row_s2),
      .align_vote_in_sync_s2 (in_sync_s2),
      .align_vote_tick_s2    (tick_s2),
      .lane_vote_word_fail_s2(lane_align_word_fail_s2),
      .lane_vote_tick_s2     (lane_align_tick_s2),
      .vote_align_adopt_s2   (vote_adopt_s2),
      .vote_align_tick_s2    (vote_tick_s2),
      .vote_align_tick_bad_s2(vote_tick_bad_s2)
  );

  // joins at row 0
  // Prepare the joins a cycle ahead, so the fifo read address comes from a register.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_age
    assign age_ok_next_s2[lane] = lane_align_zero_s1[lane] ||
        (lane_align_zero_age_s2[lane] < AGE_LIMIT);
  end

  always_comb begin
    if (!run_s2) begin
      join_ready_next_s2 = startup_set_s2 & ctrl_rx_lane_en & age_ok_next_s2;
    end else if (last_row_s2) begin
      join_ready_next_s2 = searching_s2 & ~late_s2 & ctrl_rx_lane_en & age_ok_next_s2;
    end else if (!read_s2) begin
      join_ready_next_s2 = join_mask_s2 & ~in_sync_s2 & lane_en_s2 & age_ok_next_s2;
    end else begin
      join_ready_next_s2 = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_ready_s2 <= '0;
      first_row_s2  <= 1'b0;
    end else begin
      join_ready_s2 <= join_ready_next_s2;
      first_row_s2  <= read_next_s2 && (row_next_s2 == '0);
    end
  end

  assign align_lane_read_s2 = read_s2;
  assign align_lane_row_s2 = row_s2;
  assign align_lane_join_s2 = {NUM_LANES{first_row_s2}} & join_ready_s2;

  // verdicts at row 15
  assign word_fail_s2 = lane_align_word_fail_s2 | lane_align_word_bad_s2;
  assign crc_fail_s2 = lane_align_crc_bad_s2 & ~word_fail_s2;
  assign slip_s2 = in_sync_s2 & (word_fail_s2 | vote_tick_bad_s2);
  assign lane_fail_s2 = ~in_sync_s2 | word_fail_s2 | lane_align_id_bad_s2 | crc_fail_s2 |
      vote_tick_bad_s2;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_events
    assign events_s2[lane] = '{
            crc: in_sync_s2[lane] && crc_fail_s2[lane],
            framing: in_sync_s2[lane] && (word_fail_s2[lane] || lane_align_id_bad_s2[lane]),
            slip: slip_s2[lane],
            skew: late_refuse_s2[lane] && !realign_s2
        };
  end

  // stretch for late lanes, bounded by the lanes that stay in sync and the lanes that join
  assign searching_s2 = lane_en_s2 & ~in_sync_s2;
  assign stay_s2      = in_sync_s2 & ~lane_align_word_fail_s2 & ~vote_tick_bad_s2;
  assign early_s2     = searching_s2 & ~late_s2;

  // Every bound is prepared from registers, and the read of row 15 and the lane enables enter
  // only the last gates, because they settle last.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_bound
    for (genvar distance = 0; distance < 2 ** STRETCH_W; distance++) begin : g_distance
      if (distance >= 1 && distance <= LATE_MAX) begin : g_used
        assign stay_bound_s2[lane][distance] = stay_s2[lane] &&
            (lane_align_fill_s2[lane] > FILL_W'(DEPTH - distance));
        assign early_bound_s2[lane][distance] = early_s2[lane] &&
            (lane_align_zero_age_s2[lane] < AGE_LIMIT) &&
            (({1'b0, lane_align_zero_age_s2[lane]} + (AGE_W + 1)'(distance)) >
             (AGE_W + 1)'(AGE_LIMIT - 1));
      end else begin : g_unused
        assign stay_bound_s2[lane][distance]  = 1'b1;
        assign early_bound_s2[lane][distance] = 1'b1;
      end
      assign lane_blocks_s2[distance][lane] = ctrl_rx_lane_en[lane] &&
          ((stay_bound_s2[lane][distance] && !lane_align_word_bad_s2[lane]) ||
           (early_bound_s2[lane][distance] && !lane_align_zero_s1[lane]));
    end
  end

  for (genvar distance = 0; distance < 2 ** STRETCH_W; distance++) begin : g_allowed
    assign stretch_allowed_s2[distance] = !(|lane_blocks_s2[distance]);
  end

  assign late_candidate_s2 = late_s2 & ctrl_rx_lane_en;

  for (genvar distance = 0; distance < 2 ** STRETCH_W; distance++) begin : g_late_at
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      assign late_match_s2[distance][lane] = late_candidate_s2[lane] &&
          (late_distance_s2[lane] == STRETCH_W'(distance));
    end
    assign late_at_s2[distance] = |late_match_s2[distance];
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_accept
    logic [2**STRETCH_W-1:0] lane_match;
    for (genvar distance = 0; distance < 2 ** STRETCH_W; distance++) begin : g_distance
      assign lane_match[distance] = late_match_s2[distance][lane];
    end
    assign late_accept_s2[lane] = |(lane_match & stretch_allowed_s2);
    assign late_refuse_s2[lane] = |(lane_match & ~stretch_allowed_s2);
  end

  // largest accepted lateness
  assign stretch_take_s2 = late_at_s2 & stretch_allowed_s2;

  for (genvar distance = 0; distance < 2 ** STRETCH_W; distance++) begin : g_top
    if (distance == 2 ** STRETCH_W - 1) begin : g_last
      assign stretch_top_s2[distance] = stretch_take_s2[distance];
    end else begin : g_lower
      assign stretch_top_s2[distance] = stretch_take_s2[distance] &&
          !(|stretch_take_s2[2**STRETCH_W-1:distance+1]);
    end
  end

  always_comb begin
    stretch_s2 = '0;
    for (int distance = 0; distance < 2 ** STRETCH_W; distance++) begin
      stretch_s2 = stretch_s2 | ({STRETCH_W{stretch_top_s2[distance]}} & STRETCH_W'(distance));
    end
  end

  // aligner state
  always_comb begin
    state_next_s2 = state_s2;
    case (state_s2)
      ALIGN_IDLE: begin
        if (startup_first_s2 && !ctrl_rx_realign) begin
          state_next_s2 = ALIGN_COLLECT;
        end
      end
      ALIGN_COLLECT: begin
        if (ctrl_rx_realign) begin
          state_next_s2 = ALIGN_IDLE;
        end else if (startup_go_s2) begin
          state_next_s2 = ALIGN_RUN;
        end
      end
      ALIGN_RUN: begin
        if (realign_s2 && (last_row_s2 || !read_s2)) begin
          state_next_s2 = ALIGN_IDLE;
        end
      end
      default: state_next_s2 = ALIGN_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_s2 <= ALIGN_IDLE;
    end else begin
      state_s2 <= state_next_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_time_s2 <= TIME_W'(1);
    end else begin
      collect_time_s2 <= (state_s2 == ALIGN_COLLECT) ? collect_time_s2 + TIME_W'(1) : TIME_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_pending_s2 <= 1'b0;
    end else begin
      realign_pending_s2 <= run_s2 && read_s2 && !last_row_s2 && realign_s2;
    end
  end

  // row counter and stretch
  always_comb begin
    read_next_s2         = read_s2;
    row_next_s2          = row_s2;
    stretch_left_next_s2 = stretch_left_s2;
    if (!run_s2) begin
      read_next_s2 = (state_s2 == ALIGN_COLLECT) && startup_go_s2 && !ctrl_rx_realign;
      row_next_s2  = '0;
    end else if (read_s2) begin
      row_next_s2 = row_s2 + ROW_W'(1);
      if (last_row_s2 && (realign_s2 || (stretch_s2 != '0))) begin
        read_next_s2         = 1'b0;
        stretch_left_next_s2 = stretch_s2;
      end
    end else begin
      read_next_s2         = !realign_s2 && (stretch_left_s2 == STRETCH_W'(1));
      stretch_left_next_s2 = stretch_left_s2 - STRETCH_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s2         <= 1'b0;
      row_s2          <= '0;
      stretch_left_s2 <= '0;
    end else begin
      read_s2         <= read_next_s2;
      row_s2          <= row_next_s2;
      stretch_left_s2 <= stretch_left_next_s2;
    end
  end

  // lane state, changed at tick boundaries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sync_s2 <= '0;
    end else if (!run_s2 || (last_row_s2 && realign_s2)) begin
      in_sync_s2 <= '0;
    end else if (last_row_s2) begin
      in_sync_s2 <= in_sync_s2 & ~slip_s2 & ctrl_rx_lane_en;
    end else if (first_row_s2) begin
      in_sync_s2 <= in_sync_s2 | align_lane_join_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_en_s2 <= '0;
    end else if (!run_s2 || last_row_s2) begin
      lane_en_s2 <= ctrl_rx_lane_en;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_mask_s2 <= '0;
    end else if (last_row_s2) begin
      join_mask_s2 <= searching_s2 & ~(late_s2 & ~late_accept_s2);
    end
  end

  // late lanes
  // A word 0 first readable 8 cycles after row 0 is late only when its frame carries the tick
  // being read, otherwise it joins the next tick with read delay 9.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_late
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        late_s2[lane]          <= 1'b0;
        late_wait_s2[lane]     <= 1'b0;
        late_distance_s2[lane] <= '0;
      end else if (!run_s2 || last_row_s2) begin
        late_s2[lane]      <= 1'b0;
        late_wait_s2[lane] <= 1'b0;
      end else if (lane_align_zero_age_s2[lane] == '0) begin
        late_s2[lane] <= searching_s2[lane] && read_s2 && (row_s2 != '0) &&
            (row_s2 < LATE_LAST_ROW);
        late_wait_s2[lane] <= searching_s2[lane] && read_s2 && (row_s2 == LATE_LAST_ROW);
        late_distance_s2[lane] <= row_s2[STRETCH_W-1:0];
      end else if (late_wait_s2[lane] && lane_align_head_s2[lane]) begin
        late_s2[lane]      <= lane_align_head_tick_s2[lane] == vote_tick_s2;
        late_wait_s2[lane] <= 1'b0;
      end
    end
  end

  // tick number and stretch flag of the tick being read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_s2      <= '0;
      stretched_s2 <= 1'b0;
    end else if (!run_s2) begin
      tick_s2      <= startup_tick_s2;
      stretched_s2 <= 1'b0;
    end else if (last_row_s2) begin
      tick_s2      <= vote_tick_s2 + TICK_W'(1);
      stretched_s2 <= stretch_s2 != '0;
    end
  end

  // tick record and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_solver_rec_valid <= 1'b0;
      rx_ctrl_lane_events <= '0;
      rx_ctrl_adopt       <= 1'b0;
      rx_ctrl_stretch     <= 1'b0;
    end else begin
      rx_solver_rec_valid <= last_row_s2;
      rx_ctrl_lane_events <= last_row_s2 ? events_s2 : '0;
      rx_ctrl_adopt       <= last_row_s2 && vote_adopt_s2;
      rx_ctrl_stretch     <= last_row_s2 && !realign_s2 && (stretch_s2 != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (last_row_s2) begin
      rx_solver_rec <= '{
          tick: vote_tick_s2,
          lane_fail: lane_fail_s2,
          out_of_sync: ~in_sync_s2,
          adopted: vote_adopt_s2,
          stretched: stretched_s2,
          epoch: '0,
          configured: 1'b0
      };
    end
  end

  assign rx_ctrl_state   = state_s2;
  assign rx_ctrl_in_sync = in_sync_s2;

endmodule
