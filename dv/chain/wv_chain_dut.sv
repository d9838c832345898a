module wv_chain_dut
  import wv_pkg::*;
#(
    parameter int unsigned NUM_TREES  = 16,
    parameter int unsigned TREE_DEPTH = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [ NUM_LANES-1:0]                 rx_valid,
    input  logic [ NUM_LANES-1:0][    DATA_W-1:0] rx_data,
    input  logic [ NUM_LANES-1:0][SIDEBAND_W-1:0] rx_sideband,
    output logic                                  link_valid,
    output logic [    DATA_W-1:0]                 link_data,
    output logic [SIDEBAND_W-1:0]                 link_sideband,
    output logic                                  tx_valid,
    output logic [    DATA_W-1:0]                 tx_data,
    output logic [SIDEBAND_W-1:0]                 tx_sideband,
    input  logic                                  trigger_psel,
    input  logic                                  trigger_penable,
    input  logic                                  trigger_pwrite,
    input  logic [APB_ADDR_W-1:0]                 trigger_paddr,
    input  logic [APB_DATA_W-1:0]                 trigger_pwdata,
    output logic [APB_DATA_W-1:0]                 trigger_prdata,
    output logic                                  trigger_pready,
    output logic                                  trigger_pslverr,
    input  logic                                  classifier_psel,
    input  logic                                  classifier_penable,
    input  logic                                  classifier_pwrite,
    input  logic [APB_ADDR_W-1:0]                 classifier_paddr,
    input  logic [APB_DATA_W-1:0]                 classifier_pwdata,
    output logic [APB_DATA_W-1:0]                 classifier_prdata,
    output logic                                  classifier_pready,
    output logic                                  classifier_pslverr
);

  logic                  trigger_classifier_valid;
  logic [    DATA_W-1:0] trigger_classifier_data;
  logic [SIDEBAND_W-1:0] trigger_classifier_sideband;

  wv_top u_trigger (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx_valid   (rx_valid),
      .rx_data    (rx_data),
      .rx_sideband(rx_sideband),
      .tx_valid   (trigger_classifier_valid),
      .tx_data    (trigger_classifier_data),
      .tx_sideband(trigger_classifier_sideband),
      .psel       (trigger_psel),
      .penable    (trigger_penable),
      .pwrite     (trigger_pwrite),
      .paddr      (trigger_paddr),
      .pwdata     (trigger_pwdata),
      .prdata     (trigger_prdata),
      .pready     (trigger_pready),
      .pslverr    (trigger_pslverr)
  );

  wv_bdt_top #(
      .NUM_TREES (NUM_TREES),
      .TREE_DEPTH(TREE_DEPTH)
  ) u_classifier (
      .clk        (clk),
      .rst_n      (rst_n),
      .rx_valid   (trigger_classifier_valid),
      .rx_data    (trigger_classifier_data),
      .rx_sideband(trigger_classifier_sideband),
      .tx_valid   (tx_valid),
      .tx_data    (tx_data),
      .tx_sideband(tx_sideband),
      .psel       (classifier_psel),
      .penable    (classifier_penable),
      .pwrite     (classifier_pwrite),
      .paddr      (classifier_paddr),
      .pwdata     (classifier_pwdata),
      .prdata     (classifier_prdata),
      .pready     (classifier_pready),
      .pslverr    (classifier_pslverr)
  );

  assign link_valid    = trigger_classifier_valid;
  assign link_data     = trigger_classifier_data;
  assign link_sideband = trigger_classifier_sideband;

endmodule
