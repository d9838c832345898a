module wv_tick_vote
  import wv_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             align_vote_read_s2,
    input  logic [    ROW_W-1:0]             align_vote_row_s2,
    input  logic [NUM_LANES-1:0]             align_vote_in_sync_s2,
    input  logic [   TICK_W-1:0]             align_vote_tick_s2,
    input  logic [NUM_LANES-1:0]             lane_vote_word_fail_s2,
    input  logic [NUM_LANES-1:0][TICK_W-1:0] lane_vote_tick_s2,
    output logic                             vote_align_adopt_s2,
    output logic [   TICK_W-1:0]             vote_align_tick_s2,
    output logic [NUM_LANES-1:0]             vote_align_tick_bad_s2
);

  localparam int unsigned COUNT_W = $clog2(NUM_LANES + 1);
  localparam int unsigned PAIRS = NUM_LANES * (NUM_LANES - 1) / 2;
  localparam int unsigned TICK_WORDS = TICK_W / SIDEBAND_W;
  localparam logic [ROW_W-1:0] COMPARE_ROW = ROW_W'(SB_TICK_FIRST + TICK_WORDS);
  localparam logic [ROW_W-1:0] COUNT_ROW = COMPARE_ROW + ROW_W'(1);
  localparam logic [ROW_W-1:0] SELECT_ROW = COMPARE_ROW + ROW_W'(2);

  logic [    PAIRS-1:0]                same_s2;
  logic [NUM_LANES-1:0][NUM_LANES-1:0] same_full_s2;
  logic [NUM_LANES-1:0]                counted_s2;
  logic [NUM_LANES-1:0]                shown_s2;
  logic [NUM_LANES-1:0]                majority_s2;
  logic [NUM_LANES-1:0]                majority_next_s2;
  logic [  COUNT_W-1:0]                sync_count_s2;
  logic [NUM_LANES-1:0]                winner_s2;
  logic                                adopt_next_s2;
  logic [   TICK_W-1:0]                winner_tick_s2;
  logic [NUM_LANES-1:0]                tick_bad_next_s2;

  // pairwise compare, once the tick nibbles are in
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_compare
    for (genvar other = 0; other < NUM_LANES; other++) begin : g_other
      if (other > lane) begin : g_upper
        localparam int unsigned PAIR =
            lane * NUM_LANES - (lane * (lane + 1)) / 2 + other - lane - 1;
        always_ff @(posedge clk) begin
          if (align_vote_read_s2 && (align_vote_row_s2 == COMPARE_ROW)) begin
            same_s2[PAIR] <= lane_vote_tick_s2[lane] == lane_vote_tick_s2[other];
          end
        end
        assign same_full_s2[lane][other] = same_s2[PAIR];
        assign same_full_s2[other][lane] = same_s2[PAIR];
      end else if (other == lane) begin : g_diagonal
        assign same_full_s2[lane][other] = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (align_vote_read_s2 && (align_vote_row_s2 == COMPARE_ROW)) begin
        counted_s2[lane] <= lane_vote_tick_s2[lane] == align_vote_tick_s2;
        shown_s2[lane]   <= align_vote_in_sync_s2[lane] && !lane_vote_word_fail_s2[lane];
      end
    end
  end

  // strict majority of the lanes in sync
  always_comb begin
    sync_count_s2 = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      sync_count_s2 = sync_count_s2 + COUNT_W'(align_vote_in_sync_s2[lane]);
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [COUNT_W-1:0] agree_count;
      agree_count = '0;
      for (int other = 0; other < NUM_LANES; other++) begin
        agree_count = agree_count + COUNT_W'(same_full_s2[lane][other] && shown_s2[other]);
      end
      majority_next_s2[lane] = shown_s2[lane] && ({agree_count, 1'b0} > {1'b0, sync_count_s2});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      majority_s2 <= '0;
    end else if (align_vote_read_s2 && (align_vote_row_s2 == COUNT_ROW)) begin
      majority_s2 <= majority_next_s2;
    end
  end

  // adopt the majority number when it differs from the count
  assign winner_s2     = majority_s2 & (~majority_s2 + NUM_LANES'(1));
  assign adopt_next_s2 = |(majority_s2 & ~counted_s2);

  always_comb begin
    winner_tick_s2 = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      winner_tick_s2 = winner_tick_s2 | ({TICK_W{winner_s2[lane]}} & lane_vote_tick_s2[lane]);
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      tick_bad_next_s2[lane] = adopt_next_s2 ? !(|(winner_s2 & same_full_s2[lane]))
                                             : !counted_s2[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_align_adopt_s2    <= 1'b0;
      vote_align_tick_bad_s2 <= '0;
    end else if (align_vote_read_s2 && (align_vote_row_s2 == SELECT_ROW)) begin
      vote_align_adopt_s2    <= adopt_next_s2;
      vote_align_tick_bad_s2 <= tick_bad_next_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (align_vote_read_s2 && (align_vote_row_s2 == SELECT_ROW)) begin
      vote_align_tick_s2 <= adopt_next_s2 ? winner_tick_s2 : align_vote_tick_s2;
    end
  end

endmodule
