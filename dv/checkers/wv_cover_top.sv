module wv_cover_top
  import wv_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rst_sync_n,
    input logic        [NUM_LANES-1:0] rx_valid,
    input logic                        tx_valid,
    input logic                        psel,
    input raw_row_t                    rx_solver_row,
    input thresholds_t                 ctrl_cand_thresholds,
    input logic                        solver_ctrl_pending
);

  thresholds_t thresholds_q;

  always_ff @(posedge clk) begin
    thresholds_q <= ctrl_cand_thresholds;
  end

  // threshold change at each row of a tick
  covergroup cg_top_threshold_row with function sample (int unsigned row);
    cp_row: coverpoint row {bins at[] = {[0 : NUM_ROWS - 1]};}
  endgroup

  cg_top_threshold_row threshold_row_cover = new();

  always @(posedge clk) begin
    if (rst_sync_n && rx_solver_row.valid && ctrl_cand_thresholds != thresholds_q) begin
      threshold_row_cover.sample(int'(rx_solver_row.row));
    end
  end

  // reset in mid-traffic
  c_reset_during_input :
  cover property (@(posedge clk) rst_n && |rx_valid ##1 !rst_n);

  c_reset_during_output :
  cover property (@(posedge clk) rst_n && tx_valid ##1 !rst_n);

  c_reset_during_transfer :
  cover property (@(posedge clk) rst_n && psel ##1 !rst_n);

  c_reset_while_pending :
  cover property (@(posedge clk) rst_n && solver_ctrl_pending ##1 !rst_n);

  c_input_first_cycle_after_reset :
  cover property (@(posedge clk) !rst_sync_n ##1 rst_sync_n && |rx_valid);

  c_access_first_cycle_after_reset :
  cover property (@(posedge clk) !rst_sync_n ##1 rst_sync_n && psel);

endmodule

bind wv_top wv_cover_top u_cover (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rst_sync_n          (rst_sync_n),
    .rx_valid            (rx_valid),
    .tx_valid            (tx_valid),
    .psel                (psel),
    .rx_solver_row       (rx_solver_row),
    .ctrl_cand_thresholds(ctrl_cand_thresholds),
    .solver_ctrl_pending (solver_ctrl_pending)
);
