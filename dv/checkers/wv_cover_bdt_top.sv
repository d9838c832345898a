module wv_cover_bdt_top (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,
    input logic rx_valid,
    input logic tx_valid,
    input logic psel,
    input logic store_ctrl_busy
);

  // reset in mid-traffic
  c_reset_during_input :
  cover property (@(posedge clk) rst_n && rx_valid ##1 !rst_n);

  c_reset_during_output :
  cover property (@(posedge clk) rst_n && tx_valid ##1 !rst_n);

  c_reset_during_transfer :
  cover property (@(posedge clk) rst_n && psel ##1 !rst_n);

  c_reset_while_pending :
  cover property (@(posedge clk) rst_n && store_ctrl_busy ##1 !rst_n);

  // first cycle out of reset
  c_input_first_cycle_after_reset :
  cover property (@(posedge clk) !rst_sync_n ##1 rst_sync_n && rx_valid);

  c_access_first_cycle_after_reset :
  cover property (@(posedge clk) !rst_sync_n ##1 rst_sync_n && psel);

endmodule

bind wv_bdt_top wv_cover_bdt_top u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .rst_sync_n     (rst_sync_n),
    .rx_valid       (rx_valid),
    .tx_valid       (tx_valid),
    .psel           (psel),
    .store_ctrl_busy(store_ctrl_busy)
);
