interface wv_pf_dv_if (
    input logic clk
);

  logic          rst_n;
  logic          calo_rx_valid;
  logic   [63:0] calo_rx_data;
  logic   [ 3:0] calo_rx_sideband;
  logic          track_rx_valid;
  logic   [63:0] track_rx_data;
  logic   [ 3:0] track_rx_sideband;
  logic          tx_valid;
  logic   [63:0] tx_data;
  logic   [ 3:0] tx_sideband;
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic   [15:0] paddr;
  logic   [31:0] pwdata;
  logic   [31:0] prdata;
  logic          pready;
  logic          pslverr;

  // cycle n lasts from rising edge n to rising edge n + 1
  longint        cycle;

  initial cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

endinterface
