module wv_aligner
  import wv_pkg::*;
#(
    parameter  int unsigned DEPTH  = 9,
    parameter  int unsigned AGE_W  = 4,
    parameter  int unsigned END_W  = 6,
    localparam int unsigned FILL_W = $clog2(DEPTH) + 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_LANES-1:0] ctrl_rx_lane_en,
    input logic                 ctrl_rx_realign,

    input logic [NUM_LANES-1:0]             lane_align_frame_good_s2,
    input logic [NUM_LANES-1:0]             lane_align_break_s2,
    input logic [NUM_LANES-1:0][TICK_W-1:0] lane_align_head_tick_s2,
    input logic [NUM_LANES-1:0][TICK_W-1:0] lane_align_end_tick_s2,
    input logic [NUM_LANES-1:0][ END_W-1:0] lane_align_end_age_s2,
    input logic [NUM_LANES-1:0]             lane_align_run_full_s2,
    input logic [NUM_LANES-1:0]             lane_align_zero_s1,
    input logic [NUM_LANES-1:0][ AGE_W-1:0] lane_align_zero_age_s2,
    input logic [NUM_LANES-1:0][FILL_W-1:0] lane_align_fill_s2,
    input logic [NUM_LANES-1:0]             lane_align_word_bad_s2,
    input logic [NUM_LANES-1:0]             lane_align_word_fail_s2,
    input logic [NUM_LANES-1:0]             lane_align_lap_fail_s2,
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
  localparam int unsigned GAP_W = ROW_W;
  localparam int unsigned SKIP_AFTER = 3;
  localparam int unsigned SKIP_COUNT_W = $clog2(SKIP_AFTER);
  localparam int unsigned DISTANCES = 2 ** $clog2(LATE_MAX + 1);
  localparam int unsigned OFFSET_W = END_W + 2;
  localparam int unsigned COUNT_W = $clog2(2 * NUM_LANES + 1);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(DEPTH - 1);
  localparam logic [ROW_W-1:0] CLASSIFY_ROW = ROW_W'(NUM_ROWS - 2);
  localparam logic [ROW_W-1:0] LAST_ROW = '1;

  typedef logic signed [OFFSET_W-1:0] offset_t;

  // what row 14 learns about a searching lane for the decision at row 15
  typedef struct packed {
    logic early;
    logic late;
    logic distant;
    logic run_full;
    logic [GAP_W-1:0] distance;
  } lane_class_t;

  align_state_e                                   state_s2;
  align_state_e                                   state_next_s2;
  logic                                           read_s2;
  logic                                           read_next_s2;
  logic         [       ROW_W-1:0]                row_s2;
  logic         [       ROW_W-1:0]                row_next_s2;
  logic         [       GAP_W-1:0]                gap_left_s2;
  logic         [       GAP_W-1:0]                gap_left_next_s2;
  logic         [      TIME_W-1:0]                collect_time_s2;
  logic                                           realign_pending_s2;
  logic                                           realign_s2;
  logic                                           restart_s2;
  logic                                           stop_s2;
  logic         [SKIP_COUNT_W-1:0]                skip_count_s2;
  logic                                           run_s2;
  logic                                           first_row_s2;
  logic                                           last_row_s2;

  logic         [   NUM_LANES-1:0]                in_sync_s2;
  logic         [   NUM_LANES-1:0]                lane_en_s2;
  logic         [   NUM_LANES-1:0]                join_mask_s2;
  logic         [   NUM_LANES-1:0]                reload_mask_s2;
  logic         [   NUM_LANES-1:0]                age_ok_next_s2;
  logic         [   NUM_LANES-1:0]                join_ready_s2;
  logic         [   NUM_LANES-1:0]                join_ready_next_s2;
  logic         [   NUM_LANES-1:0]                searching_s2;
  logic         [      TICK_W-1:0]                tick_s2;
  logic         [      TICK_W-1:0]                tick_back1_s2;
  logic         [      TICK_W-1:0]                tick_back2_s2;
  logic         [      TICK_W-1:0]                tick_step1_s2;
  logic         [      TICK_W-1:0]                tick_step2_s2;
  logic                                           stretched_s2;
  logic                                           moved_s2;

  logic                                           startup_first_s2;
  logic                                           startup_go_s2;
  logic         [   NUM_LANES-1:0]                startup_set_s2;
  logic         [      TICK_W-1:0]                startup_tick_s2;

  logic                                           vote_adopt_s2;
  logic         [      TICK_W-1:0]                vote_tick_s2;
  logic         [   NUM_LANES-1:0]                vote_tick_bad_s2;

  logic         [   NUM_LANES-1:0]                place_bad_s2;
  logic         [   NUM_LANES-1:0]                judged_bad_s2;
  logic         [   NUM_LANES-1:0]                framing_bad_s2;
  logic         [   NUM_LANES-1:0]                slip_s2;
  logic         [   NUM_LANES-1:0]                lane_fail_s2;
  lane_events_t [   NUM_LANES-1:0]                events_s2;

  logic         [   NUM_LANES-1:0]                fresh_s2;
  logic                                           fresh_clear_s2;
  lane_class_t  [   NUM_LANES-1:0]                class_s2;
  lane_class_t  [   NUM_LANES-1:0]                class_next_s2;

  logic         [   NUM_LANES-1:0]                held_s2;
  logic                                           any_held_s2;
  logic         [   NUM_LANES-1:0]                stay_s2;
  logic         [   NUM_LANES-1:0]                early_s2;
  logic         [   NUM_LANES-1:0]                late_s2;
  logic         [   NUM_LANES-1:0]                ready_s2;
  logic         [   NUM_LANES-1:0]                refuse_s2;
  logic         [   NUM_LANES-1:0]                accept_s2;
  logic         [   NUM_LANES-1:0]                sync_back1_s2;
  logic         [   NUM_LANES-1:0]                sync_back2_s2;
  logic         [   NUM_LANES-1:0]                recent_s2;
  logic         [   NUM_LANES-1:0]                run_full_s2;
  logic         [   NUM_LANES-1:0]                pending_s2;
  logic         [     COUNT_W-1:0]                refused_count_s2;
  logic         [     COUNT_W-1:0]                kept_count_s2;
  logic         [   DISTANCES-1:0][NUM_LANES-1:0] late_blocks_s2;
  logic         [   DISTANCES-1:0][NUM_LANES-1:0] skip_blocks_s2;
  logic         [   DISTANCES-1:0]                late_allowed_s2;
  logic         [   DISTANCES-1:0]                skip_allowed_s2;
  logic         [   DISTANCES-1:0]                accepted_at_s2;
  logic         [       GAP_W-1:0]                stretch_s2;
  logic         [       GAP_W-1:0]                surplus_s2;
  logic                                           skip_s2;
  logic                                           surplus_seen_s2;
  logic         [   NUM_LANES-1:0]                join_set_s2;
  logic         [       GAP_W-1:0]                gap_s2;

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

  // verdicts at row 15
  // A frame read in place with a failed crc is judged on the crc alone, so a bit error in its
  // word indices or tick number costs that tick and never a slip.
  assign place_bad_s2 = lane_align_lap_fail_s2 | lane_align_word_bad_s2;
  assign judged_bad_s2 = ~lane_align_crc_bad_s2 & (lane_align_word_fail_s2 | vote_tick_bad_s2);
  assign slip_s2 = in_sync_s2 & (place_bad_s2 | judged_bad_s2);
  assign lane_fail_s2 = ~in_sync_s2 | place_bad_s2 | lane_align_crc_bad_s2 |
      lane_align_word_fail_s2 | lane_align_id_bad_s2 | vote_tick_bad_s2;

  assign framing_bad_s2 = place_bad_s2 |
      (~lane_align_crc_bad_s2 & (lane_align_word_fail_s2 | lane_align_id_bad_s2));

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_events
    assign events_s2[lane] = '{
            crc: in_sync_s2[lane] && !place_bad_s2[lane] && lane_align_crc_bad_s2[lane],
            framing: in_sync_s2[lane] && framing_bad_s2[lane],
            slip: slip_s2[lane],
            skew: refuse_s2[lane] && !restart_s2 && !realign_s2
        };
  end

  // good frames of searching lanes since the last decision
  assign fresh_clear_s2 = (read_s2 && (row_s2 == CLASSIFY_ROW)) || (!run_s2 && !startup_go_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_s2 <= '0;
    end else begin
      fresh_s2 <= lane_align_frame_good_s2 |
          (fresh_s2 & ~lane_align_break_s2 & {NUM_LANES{!fresh_clear_s2}});
    end
  end

  // offset of each lane's newest good frame, taken at row 14
  // The frame ended end_age + 2 cycles before the decision, and its tick number may lag the
  // aligner's by 0 to 2 within a window of at most 32 cycles.
  always_ff @(posedge clk) begin
    if (read_s2 && (row_s2 == LAST_ROW - ROW_W'(2))) begin
      tick_back1_s2 <= vote_tick_s2 - TICK_W'(1);
      tick_back2_s2 <= vote_tick_s2 - TICK_W'(2);
      tick_step1_s2 <= vote_tick_s2 + TICK_W'(1);
      tick_step2_s2 <= vote_tick_s2 + TICK_W'(2);
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_class
    offset_t ago;
    offset_t offset;
    logic    known;

    always_comb begin
      ago   = offset_t'(lane_align_end_age_s2[lane]) + offset_t'(2);
      known = 1'b1;
      if (lane_align_end_tick_s2[lane] == vote_tick_s2) begin
        offset = -ago;
      end else if (lane_align_end_tick_s2[lane] == tick_back1_s2) begin
        offset = offset_t'(NUM_ROWS) - ago;
      end else if (lane_align_end_tick_s2[lane] == tick_back2_s2) begin
        offset = offset_t'(2 * NUM_ROWS) - ago;
      end else begin
        offset = '0;
        known  = 1'b0;
      end
      class_next_s2[lane].early = known && (offset >= -offset_t'(LATE_MAX)) && (offset <= 0);
      class_next_s2[lane].late = known && (offset >= 1) && (offset <= offset_t'(LATE_MAX));
      class_next_s2[lane].distant = !class_next_s2[lane].early && !class_next_s2[lane].late;
      class_next_s2[lane].run_full = lane_align_run_full_s2[lane];
      class_next_s2[lane].distance = class_next_s2[lane].late ? GAP_W'(offset) : GAP_W'(-offset);
    end

    always_ff @(posedge clk) begin
      if (read_s2 && (row_s2 == CLASSIFY_ROW)) begin
        class_s2[lane] <= class_next_s2[lane];
      end
    end
  end

  // lanes at the decision
  // The held lanes bound the decision whether or not they slip at row 15, so the read of row 15
  // never reaches the stretch and skip logic. Lanes are not judged in a tick that adopts a tick
  // number, because their frames may still carry the old numbering.
  assign searching_s2 = lane_en_s2 & ~in_sync_s2;
  assign held_s2 = in_sync_s2 & ctrl_rx_lane_en & ~lane_align_lap_fail_s2;
  assign any_held_s2 = |held_s2;
  assign stay_s2 = held_s2 & ~slip_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_s2 <= '0;
    end else if (read_s2 && (row_s2 == CLASSIFY_ROW)) begin
      ready_s2 <= searching_s2 & fresh_s2 & {NUM_LANES{!vote_adopt_s2}};
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_ready
    assign early_s2[lane] = ready_s2[lane] && ctrl_rx_lane_en[lane] && class_s2[lane].early;
    assign late_s2[lane] = ready_s2[lane] && ctrl_rx_lane_en[lane] && class_s2[lane].late;
    assign run_full_s2[lane] = class_s2[lane].run_full;
  end

  // bounds of a stretch by each lateness and of a skip by each surplus
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_bound
    for (genvar distance = 0; distance < DISTANCES; distance++) begin : g_distance
      if (distance >= 1 && distance <= LATE_MAX) begin : g_used
        assign late_blocks_s2[distance][lane] =
            (held_s2[lane] && (lane_align_fill_s2[lane] > FILL_W'(DEPTH - distance))) ||
            (early_s2[lane] && (class_s2[lane].distance > GAP_W'(LATE_MAX - distance)));
        assign skip_blocks_s2[distance][lane] =
            (held_s2[lane] && (lane_align_fill_s2[lane] <= FILL_W'(distance))) ||
            (early_s2[lane] && (class_s2[lane].distance < GAP_W'(distance)));
      end else begin : g_unused
        assign late_blocks_s2[distance][lane] = 1'b1;
        assign skip_blocks_s2[distance][lane] = 1'b1;
      end
    end
  end

  for (genvar distance = 0; distance < DISTANCES; distance++) begin : g_allowed
    assign late_allowed_s2[distance] = !(|late_blocks_s2[distance]);
    assign skip_allowed_s2[distance] = !(|skip_blocks_s2[distance]);
  end

  // lanes due at the start of the last two ticks read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_back1_s2 <= '0;
      sync_back2_s2 <= '0;
    end else if (!run_s2) begin
      sync_back1_s2 <= '0;
      sync_back2_s2 <= '0;
    end else if (last_row_s2) begin
      sync_back1_s2 <= in_sync_s2 | join_mask_s2;
      sync_back2_s2 <= sync_back1_s2;
    end
  end

  assign recent_s2 = join_mask_s2 | sync_back1_s2 | sync_back2_s2;

  // refused and accepted lanes, and the largest accepted lateness
  // With a lane held, a late lane that was due in none of the last three ticks needs a run of 16
  // good frames, so a lane that fails every few ticks cannot keep pulling the read point.
  always_comb begin
    accepted_at_s2 = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic allowed;
      logic trusted;
      allowed = late_allowed_s2[class_s2[lane].distance[$clog2(DISTANCES)-1:0]];
      trusted = recent_s2[lane] || run_full_s2[lane] || !any_held_s2;
      refuse_s2[lane] = ready_s2[lane] && ctrl_rx_lane_en[lane] &&
          (class_s2[lane].distant || (class_s2[lane].late && !allowed));
      accept_s2[lane] = late_s2[lane] && allowed && trusted;
      if (accept_s2[lane]) begin
        accepted_at_s2[class_s2[lane].distance[$clog2(DISTANCES)-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    stretch_s2 = '0;
    surplus_s2 = '0;
    for (int distance = 1; distance < DISTANCES; distance++) begin
      if (accepted_at_s2[distance]) begin
        stretch_s2 = GAP_W'(distance);
      end
      if (skip_allowed_s2[distance]) begin
        surplus_s2 = GAP_W'(distance);
      end
    end
  end

  // a skip needs a surplus at three decisions in a row
  assign surplus_seen_s2 = any_held_s2 && (stretch_s2 == '0) && skip_allowed_s2[1];
  assign skip_s2 = surplus_seen_s2 && (skip_count_s2 == SKIP_COUNT_W'(SKIP_AFTER - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_count_s2 <= '0;
    end else if (!run_s2) begin
      skip_count_s2 <= '0;
    end else if (last_row_s2) begin
      skip_count_s2 <= (surplus_seen_s2 && !skip_s2) ? skip_count_s2 + SKIP_COUNT_W'(1) : '0;
    end
  end

  // back to start-up when no lane is held and more ready lanes are refused than join
  // The lanes in sync at the start of the tick count with those that join, because they are judged
  // at the next decision and one refused lane must not cost the ticks of a restart.
  assign pending_s2 = in_sync_s2 & ctrl_rx_lane_en;
  assign refused_count_s2 = COUNT_W'($countones(refuse_s2));
  assign kept_count_s2 = COUNT_W'($countones(join_set_s2)) + COUNT_W'($countones(pending_s2));
  assign restart_s2 = !any_held_s2 && (refused_count_s2 > kept_count_s2);
  assign stop_s2 = realign_s2 || restart_s2;
  assign join_set_s2 = early_s2 | accept_s2;

  always_comb begin
    if (stretch_s2 != '0) begin
      gap_s2 = stretch_s2;
    end else if (skip_s2) begin
      gap_s2 = GAP_W'(NUM_ROWS) - surplus_s2;
    end else begin
      gap_s2 = '0;
    end
  end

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
      join_ready_next_s2 = join_set_s2 & ctrl_rx_lane_en & age_ok_next_s2;
    end else if (!read_s2) begin
      join_ready_next_s2 = (join_mask_s2 & ~in_sync_s2 & lane_en_s2 & age_ok_next_s2) |
          (reload_mask_s2 & in_sync_s2 & age_ok_next_s2);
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
  assign align_lane_row_s2  = row_s2;
  assign align_lane_join_s2 = {NUM_LANES{first_row_s2}} & join_ready_s2;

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
        if ((realign_s2 && !read_s2) || (stop_s2 && last_row_s2)) begin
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

  // row counter, stretch and skip
  always_comb begin
    read_next_s2     = read_s2;
    row_next_s2      = row_s2;
    gap_left_next_s2 = gap_left_s2;
    if (!run_s2) begin
      read_next_s2 = (state_s2 == ALIGN_COLLECT) && startup_go_s2 && !ctrl_rx_realign;
      row_next_s2  = '0;
    end else if (read_s2) begin
      row_next_s2 = row_s2 + ROW_W'(1);
      if (last_row_s2 && (stop_s2 || (gap_s2 != '0))) begin
        read_next_s2     = 1'b0;
        gap_left_next_s2 = gap_s2;
      end
    end else begin
      read_next_s2     = !realign_s2 && (gap_left_s2 == GAP_W'(1));
      gap_left_next_s2 = gap_left_s2 - GAP_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s2     <= 1'b0;
      row_s2      <= '0;
      gap_left_s2 <= '0;
    end else begin
      read_s2     <= read_next_s2;
      row_s2      <= row_next_s2;
      gap_left_s2 <= gap_left_next_s2;
    end
  end

  // lane state, changed at tick boundaries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sync_s2 <= '0;
    end else if (!run_s2 || (last_row_s2 && stop_s2) || (realign_s2 && !read_s2)) begin
      in_sync_s2 <= '0;
    end else if (last_row_s2) begin
      in_sync_s2 <= in_sync_s2 & ~slip_s2 & ctrl_rx_lane_en;
    end else if (first_row_s2) begin
      // a lane without a recent word 0 at a skip cannot keep its place and leaves sync
      in_sync_s2 <= (in_sync_s2 & ~(reload_mask_s2 & ~join_ready_s2)) | align_lane_join_s2;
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
      join_mask_s2   <= '0;
      reload_mask_s2 <= '0;
    end else if (!run_s2) begin
      join_mask_s2   <= startup_set_s2 & ctrl_rx_lane_en;
      reload_mask_s2 <= '0;
    end else if (last_row_s2) begin
      join_mask_s2   <= join_set_s2;
      reload_mask_s2 <= skip_s2 ? stay_s2 : '0;
    end
  end

  // tick number and move flags of the tick being read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_s2      <= '0;
      stretched_s2 <= 1'b0;
      moved_s2     <= 1'b0;
    end else if (!run_s2) begin
      tick_s2      <= startup_tick_s2;
      stretched_s2 <= 1'b0;
      moved_s2     <= 1'b0;
    end else if (last_row_s2) begin
      tick_s2      <= skip_s2 ? tick_step2_s2 : tick_step1_s2;
      stretched_s2 <= (gap_s2 != '0) && !skip_s2;
      moved_s2     <= skip_s2;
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
      rx_ctrl_stretch     <= last_row_s2 && !stop_s2 && (gap_s2 != '0);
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
          moved: moved_s2,
          epoch: '0,
          configured: 1'b0
      };
    end
  end

  assign rx_ctrl_state   = state_s2;
  assign rx_ctrl_in_sync = in_sync_s2;

endmodule
