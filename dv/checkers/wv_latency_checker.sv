module wv_latency_checker
  import wv_pkg::*;
#(
    parameter int unsigned DELAY = LATENCY - 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  align_lane_read_s2,
    input logic     [ ROW_W-1:0] align_lane_row_s2,
    input raw_row_t              rx_solver_row,
    input logic                  rx_solver_rec_valid,
    input logic                  framer_ctrl_frame_sent,
    input logic                  tx_valid,
    input logic     [DATA_W-1:0] tx_data
);

  localparam logic [ROW_W-1:0] LAST_ROW = '1;

  logic [DELAY-1:0] records;

  // records in flight, cleared by reset like the pipeline itself
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records <= '0;
    end else begin
      records <= {records[DELAY-2:0], rx_solver_rec_valid};
    end
  end

  // receiver, row 15 read at t + 2 and its record at t + 3
  a_record_after_last_read :
  assert property (@(posedge clk) disable iff (!rst_n) rx_solver_rec_valid == $past(
      align_lane_read_s2 && (align_lane_row_s2 == LAST_ROW)
  ))
  else $error("tick record not in the cycle after the read of row 15");

  a_record_with_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_rec_valid == (rx_solver_row.valid && (rx_solver_row.row == LAST_ROW)))
  else $error("tick record not with row 15");

  a_rows_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_row.valid && (rx_solver_row.row != LAST_ROW) |=>
      rx_solver_row.valid && (rx_solver_row.row == $past(
      rx_solver_row.row
  ) + 1'b1))
  else $error("receiver rows of a tick not consecutive");

  a_tick_starts_at_row_0 :
  assert property (@(posedge clk) disable iff (!rst_n) rx_solver_row.valid && !$past(
      rx_solver_row.valid && (rx_solver_row.row != LAST_ROW)
  ) |-> rx_solver_row.row == '0)
  else $error("receiver tick does not start at row 0");

  // back end, word 0 at t + 22
  a_word_0_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) framer_ctrl_frame_sent == records[DELAY-1])
  else $error("output word 0 not %0d cycles after the tick record", DELAY);

  a_word_0_on_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      framer_ctrl_frame_sent |-> tx_valid && (tx_data[DATA_W-1-:ROW_W] == '0))
  else $error("output word 0 not on the lane with the frame");

endmodule

bind wv_top wv_latency_checker u_latency_checker (
    .clk                   (clk),
    .rst_n                 (rst_sync_n),
    .align_lane_read_s2    (u_link_rx.align_lane_read_s2),
    .align_lane_row_s2     (u_link_rx.align_lane_row_s2),
    .rx_solver_row         (rx_solver_row),
    .rx_solver_rec_valid   (rx_solver_rec_valid),
    .framer_ctrl_frame_sent(framer_ctrl_frame_sent),
    .tx_valid              (tx_valid),
    .tx_data               (tx_data)
);
