// the vote with its rows read the way the aligner reads them, in order from row 0 after reset
module wv_tick_vote_env
  import wv_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             align_vote_read_s2,
    input  logic [NUM_LANES-1:0]             align_vote_in_sync_s2,
    input  logic [   TICK_W-1:0]             align_vote_tick_s2,
    input  logic [NUM_LANES-1:0]             lane_vote_word_fail_s2,
    input  logic [NUM_LANES-1:0][TICK_W-1:0] lane_vote_tick_s2,
    output logic                             vote_align_adopt_s2,
    output logic [   TICK_W-1:0]             vote_align_tick_s2,
    output logic [NUM_LANES-1:0]             vote_align_tick_bad_s2
);

  logic [ROW_W-1:0] env_vote_row_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_vote_row_s2 <= '0;
    end else if (align_vote_read_s2) begin
      env_vote_row_s2 <= env_vote_row_s2 + ROW_W'(1);
    end
  end

  wv_tick_vote u_vote (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .align_vote_read_s2    (align_vote_read_s2),
      .align_vote_row_s2     (env_vote_row_s2),
      .align_vote_in_sync_s2 (align_vote_in_sync_s2),
      .align_vote_tick_s2    (align_vote_tick_s2),
      .lane_vote_word_fail_s2(lane_vote_word_fail_s2),
      .lane_vote_tick_s2     (lane_vote_tick_s2),
      .vote_align_adopt_s2   (vote_align_adopt_s2),
      .vote_align_tick_s2    (vote_align_tick_s2),
      .vote_align_tick_bad_s2(vote_align_tick_bad_s2)
  );

endmodule
