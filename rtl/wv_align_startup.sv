module wv_align_startup
  import wv_pkg::*;
#(
    parameter int unsigned DEPTH       = 9,
    parameter int unsigned TIME_W      = 6,
    parameter int unsigned START_DELAY = 24
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             align_startup_idle_s2,
    input  logic                             align_startup_collect_s2,
    input  logic [   TIME_W-1:0]             align_startup_time_s2,
    input  logic [NUM_LANES-1:0]             lane_startup_good_s2,
    input  logic [NUM_LANES-1:0][TICK_W-1:0] lane_startup_tick_s2,
    output logic                             startup_align_first_s2,
    output logic                             startup_align_go_s2,
    output logic [NUM_LANES-1:0]             startup_align_set_s2,
    output logic [   TICK_W-1:0]             startup_align_tick_s2
);

  localparam int unsigned OFFSET_W = ROW_W;
  localparam int unsigned COUNT_W = $clog2(NUM_LANES + 1);
  localparam int unsigned KEY_W = COUNT_W + NUM_LANES;
  localparam logic signed [OFFSET_W:0] SKEW_LIMIT = (OFFSET_W + 1)'(DEPTH - 1);
  localparam logic signed [OFFSET_W:0] BEHIND_LIMIT = -((OFFSET_W + 1)'(NUM_ROWS - DEPTH + 1));
  localparam logic [TIME_W-1:0] COLLECT_CYCLES = TIME_W'(NUM_ROWS);
  localparam logic [TIME_W-1:0] RESULT_TIME = COLLECT_CYCLES + TIME_W'(5);

  logic [NUM_LANES-1:0]                locked_s2;
  logic [NUM_LANES-1:0][ OFFSET_W-1:0] offset_s2;
  logic [NUM_LANES-1:0][   TICK_W-1:0] tick_s2;
  logic                                record_s2;
  logic [ OFFSET_W-1:0]                record_offset_s2;

  logic [NUM_LANES-1:0][NUM_LANES-1:0] member_s2;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] member_next_s2;
  logic [NUM_LANES-1:0][    KEY_W-1:0] key_s2;
  logic [   LANE_W-1:0]                anchor_next_s2;
  logic [NUM_LANES-1:0]                set_s2;
  logic [ OFFSET_W-1:0]                anchor_offset_s2;
  logic [   LANE_W-1:0]                latest_next_s2;
  logic [ OFFSET_W-1:0]                latest_offset_s2;
  logic [   TICK_W-1:0]                latest_tick_s2;
  logic                                one_tick_s2;
  logic [   TIME_W-1:0]                start_time_s2;

  // frames completed in the collect window
  assign record_s2 = align_startup_idle_s2 ||
      (align_startup_collect_s2 && (align_startup_time_s2 < COLLECT_CYCLES));
  assign record_offset_s2 = align_startup_idle_s2 ? '0 : align_startup_time_s2[OFFSET_W-1:0];
  assign startup_align_first_s2 = align_startup_idle_s2 && (|lane_startup_good_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_s2 <= '0;
    end else if (align_startup_idle_s2) begin
      locked_s2 <= lane_startup_good_s2;
    end else if (record_s2) begin
      locked_s2 <= locked_s2 | lane_startup_good_s2;
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_record
    always_ff @(posedge clk) begin
      if (record_s2 && lane_startup_good_s2[lane]) begin
        offset_s2[lane] <= record_offset_s2;
        tick_s2[lane]   <= lane_startup_tick_s2[lane];
      end
    end
  end

  // agreement windows
  // Lane j is in the window of lane i when its frame, taken to the tick of lane i, ends 0 to
  // DEPTH-1 cycles after the frame of lane i.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int other = 0; other < NUM_LANES; other++) begin
        logic signed [OFFSET_W:0] distance;
        logic same_tick;
        logic tick_behind;
        distance = signed'({1'b0, offset_s2[other]}) - signed'({1'b0, offset_s2[lane]});
        same_tick = tick_s2[other] == tick_s2[lane];
        tick_behind = tick_s2[other] == (tick_s2[lane] - TICK_W'(1));
        if (other == lane) begin
          member_next_s2[lane][other] = locked_s2[lane];
        end else begin
          member_next_s2[lane][other] = locked_s2[lane] && locked_s2[other] &&
              ((same_tick && !distance[OFFSET_W] && (distance <= SKEW_LIMIT)) ||
               (tick_behind && (distance <= BEHIND_LIMIT)));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (align_startup_collect_s2) begin
      member_s2 <= member_next_s2;
    end
  end

  // largest window, then the one holding the lowest lane where two differ
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_key
    logic [  COUNT_W-1:0] member_count;
    logic [NUM_LANES-1:0] member_reversed;

    always_comb begin
      member_count = '0;
      for (int other = 0; other < NUM_LANES; other++) begin
        member_count = member_count + COUNT_W'(member_s2[lane][other]);
        member_reversed[NUM_LANES-1-other] = member_s2[lane][other];
      end
    end

    always_ff @(posedge clk) begin
      if (align_startup_collect_s2) begin
        key_s2[lane] <= {member_count, member_reversed};
      end
    end
  end

  // Every pair of keys is compared at once, and a lane wins when its key is above those of the
  // lanes below it and not below those above it. A tree of compares in series misses the clock.
  always_comb begin
    logic [NUM_LANES-1:0] wins;
    anchor_next_s2 = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wins[lane] = 1'b1;
      for (int other = 0; other < NUM_LANES; other++) begin
        if (other < lane) wins[lane] &= key_s2[lane] > key_s2[other];
        else if (other > lane) wins[lane] &= key_s2[lane] >= key_s2[other];
      end
      anchor_next_s2 |= wins[lane] ? LANE_W'(lane) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (align_startup_collect_s2) begin
      set_s2           <= member_s2[anchor_next_s2];
      anchor_offset_s2 <= offset_s2[anchor_next_s2];
    end
  end

  // latest lane of the set becomes the read-point lane
  always_comb begin
    logic [  NUM_LANES-1:0][OFFSET_W:0] phase;
    logic [NUM_LANES/2-1:0][OFFSET_W:0] level1_phase;
    logic [NUM_LANES/2-1:0][LANE_W-1:0] level1_lane;
    logic [NUM_LANES/4-1:0][OFFSET_W:0] level2_phase;
    logic [NUM_LANES/4-1:0][LANE_W-1:0] level2_lane;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      phase[lane] = {set_s2[lane], offset_s2[lane] - anchor_offset_s2};
    end
    for (int pair = 0; pair < NUM_LANES / 2; pair++) begin
      if (phase[2*pair+1] > phase[2*pair]) begin
        level1_phase[pair] = phase[2*pair+1];
        level1_lane[pair]  = LANE_W'(2 * pair + 1);
      end else begin
        level1_phase[pair] = phase[2*pair];
        level1_lane[pair]  = LANE_W'(2 * pair);
      end
    end
    for (int pair = 0; pair < NUM_LANES / 4; pair++) begin
      if (level1_phase[2*pair+1] > level1_phase[2*pair]) begin
        level2_phase[pair] = level1_phase[2*pair+1];
        level2_lane[pair]  = level1_lane[2*pair+1];
      end else begin
        level2_phase[pair] = level1_phase[2*pair];
        level2_lane[pair]  = level1_lane[2*pair];
      end
    end
    latest_next_s2 = (level2_phase[1] > level2_phase[0]) ? level2_lane[1] : level2_lane[0];
  end

  always_ff @(posedge clk) begin
    if (align_startup_collect_s2) begin
      latest_offset_s2 <= offset_s2[latest_next_s2];
      latest_tick_s2   <= tick_s2[latest_next_s2];
    end
  end

  // first word 0 of the read-point lane that can be read START_DELAY or more cycles
  // after the first good frame, extrapolated at one tick per NUM_ROWS cycles
  assign one_tick_s2 = (TIME_W'(latest_offset_s2) + TIME_W'(NUM_ROWS + 1)) >= TIME_W'(START_DELAY);

  always_ff @(posedge clk) begin
    if (align_startup_collect_s2) begin
      start_time_s2 <= TIME_W'(latest_offset_s2) + (one_tick_s2 ? TIME_W'(NUM_ROWS + 1)
                                                                 : TIME_W'(2 * NUM_ROWS + 1));
      startup_align_tick_s2 <= latest_tick_s2 + (one_tick_s2 ? TICK_W'(2) : TICK_W'(3));
    end
  end

  assign startup_align_set_s2 = set_s2;
  assign startup_align_go_s2 = align_startup_collect_s2 && (align_startup_time_s2 >= RESULT_TIME) &&
      ((align_startup_time_s2 + TIME_W'(1)) == start_time_s2);

endmodule
