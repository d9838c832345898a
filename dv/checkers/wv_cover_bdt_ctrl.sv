module wv_cover_bdt_ctrl
  import wv_pkg::APB_DATA_W;
  import wv_bdt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  apb_accept_s0,
    input logic                  apb_aligned_s0,
    input logic                  apb_window_s0,
    input logic                  apb_range_error_s0,
    input logic                  apb_read_only_s0,
    input logic                  apb_error_s0,
    input logic                  apb_model_read_s0,
    input logic                  apb_ready_s1,
    input logic                  apb_commit_wait_s1,
    input logic                  apb_model_write_s1,
    input logic                  apb_ctrl_write_s1,
    input logic                  store_ctrl_busy
);

  logic access;
  logic held;

  assign access = psel && penable;
  assign held   = access && !pready;

  // transfers held by a pending commit
  c_transfer_held :
  cover property (@(posedge clk) disable iff (!rst_n) held);

  c_staging_write_held :
  cover property (@(posedge clk) disable iff (!rst_n) held && apb_model_write_s1);

  c_second_commit_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      held && apb_ctrl_write_s1 && pwdata[CTRL_COMMIT_BIT]);

  c_held_transfer_completes :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && pready && apb_commit_wait_s1 && !apb_ready_s1);

  c_read_while_pending :
  cover property (@(posedge clk) disable iff (!rst_n) apb_accept_s0 && !pwrite && store_ctrl_busy);

  c_staging_read_while_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_accept_s0 && apb_model_read_s0 && store_ctrl_busy);

  // error responses
  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) access && pready && pslverr);

  c_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n) apb_accept_s0 && !apb_aligned_s0);

  c_model_range_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_accept_s0 && apb_window_s0 && apb_range_error_s0);

  c_error_write_while_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_accept_s0 && pwrite && apb_error_s0 && store_ctrl_busy);

  c_write_to_read_only :
  cover property (@(posedge clk) disable iff (!rst_n) apb_accept_s0 && pwrite && apb_read_only_s0);

  // one CTRL write that commits and clears
  c_commit_with_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
      access && pready && apb_ctrl_write_s1 && pwdata[CTRL_COMMIT_BIT] &&
      pwdata[CTRL_COUNT_CLEAR_BIT]);

endmodule

bind wv_bdt_ctrl wv_cover_bdt_ctrl u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pwdata            (pwdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .apb_accept_s0     (apb_accept_s0),
    .apb_aligned_s0    (apb_aligned_s0),
    .apb_window_s0     (apb_window_s0),
    .apb_range_error_s0(apb_range_error_s0),
    .apb_read_only_s0  (apb_read_only_s0),
    .apb_error_s0      (apb_error_s0),
    .apb_model_read_s0 (apb_model_read_s0),
    .apb_ready_s1      (apb_ready_s1),
    .apb_commit_wait_s1(apb_commit_wait_s1),
    .apb_model_write_s1(apb_write_select_s1.model),
    .apb_ctrl_write_s1 (apb_write_select_s1.ctrl),
    .store_ctrl_busy   (store_ctrl_busy)
);
