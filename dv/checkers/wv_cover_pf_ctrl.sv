module wv_cover_pf_ctrl
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_pf_pkg::*;
#(
    parameter int unsigned SELECT_W = 19
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  apb_accept_s0,
    input logic                  apb_listed_s0,
    input logic [  SELECT_W-1:0] apb_select_s0,
    input logic                  apb_counters_clear
);

  logic access_done;

  assign access_done = psel && penable && pready;

  // error responses and writes that change nothing
  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) access_done && pslverr);

  c_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) apb_accept_s0 && paddr[1:0] != '0);

  c_unlisted :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_accept_s0 && paddr[1:0] == '0 && !apb_listed_s0);

  c_write_to_read_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_accept_s0 && pwrite && apb_listed_s0 && apb_select_s0 == '0);

  // one CTRL write that clears the counters and sets PUPPI_EN, and one that clears it
  c_clear_with_puppi_on :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_counters_clear && pwdata[CTRL_PUPPI_EN_BIT]);

  c_clear_with_puppi_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_counters_clear && !pwdata[CTRL_PUPPI_EN_BIT]);

  c_transfers_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) access_done ##1 apb_accept_s0);

endmodule

bind wv_pf_ctrl wv_cover_pf_ctrl #(
    .SELECT_W($bits(write_select_t))
) u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .apb_accept_s0     (apb_accept_s0),
    .apb_listed_s0     (apb_listed_s0),
    .apb_select_s0     (apb_select_s0),
    .apb_counters_clear(apb_counters_clear)
);
