// the fifo with its load pointer taken the way the lane unit takes it, from a register that
// resets to entry 0 and captures the fifo's own write pointer
module wv_deskew_fifo_env
  import wv_pkg::*;
#(
    parameter  int unsigned DEPTH = 9,
    localparam int unsigned PTR_W = $clog2(DEPTH) + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   lane_fifo_push_s1,
    input  lane_word_t             lane_fifo_word_s1,
    input  logic                   lane_fifo_crc_ok_s1,
    input  logic                   lane_env_capture_s1,
    input  logic                   lane_fifo_pop_s2,
    input  logic                   lane_fifo_load_s2,
    output logic       [PTR_W-1:0] fifo_lane_wptr_s1,
    output logic       [PTR_W-1:0] fifo_lane_rptr_s2,
    output lane_word_t             fifo_lane_word_s2,
    output logic                   fifo_lane_crc_ok_s2,
    output logic                   fifo_lane_lap_ok_s2,
    output logic       [PTR_W-1:0] fifo_lane_fill_s2
);

  logic [PTR_W-1:0] env_fifo_load_ptr_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_fifo_load_ptr_s2 <= '0;
    end else if (lane_env_capture_s1) begin
      env_fifo_load_ptr_s2 <= fifo_lane_wptr_s1;
    end
  end

  wv_deskew_fifo #(
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lane_fifo_push_s1    (lane_fifo_push_s1),
      .lane_fifo_word_s1    (lane_fifo_word_s1),
      .lane_fifo_crc_ok_s1  (lane_fifo_crc_ok_s1),
      .fifo_lane_wptr_s1    (fifo_lane_wptr_s1),
      .lane_fifo_pop_s2     (lane_fifo_pop_s2),
      .lane_fifo_load_s2    (lane_fifo_load_s2),
      .lane_fifo_load_ptr_s2(env_fifo_load_ptr_s2),
      .fifo_lane_rptr_s2    (fifo_lane_rptr_s2),
      .fifo_lane_word_s2    (fifo_lane_word_s2),
      .fifo_lane_crc_ok_s2  (fifo_lane_crc_ok_s2),
      .fifo_lane_lap_ok_s2  (fifo_lane_lap_ok_s2),
      .fifo_lane_fill_s2    (fifo_lane_fill_s2)
  );

endmodule
