module wv_top_port_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        tx_valid,
    input logic [63:0] tx_data,
    input logic [ 3:0] tx_sideband,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);

  // the block is out of reset from the second rising edge after rst_n rises
  logic [1:0] release_count;
  logic       block_out_of_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_count <= 2'd0;
    else if (release_count != 2'd2) release_count <= release_count + 2'd1;
  end

  assign block_out_of_reset = rst_n && release_count == 2'd2;

  // Checks start once a clock edge has seen reset. A flop that powers up in the state its reset gives
  // sees no reset edge, so before that edge the simulated outputs need not be quiet.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // quiet in reset
  quiet_in_reset_a :
  assert property (@(posedge clk) reset_seen && !block_out_of_reset |-> !pready && !tx_valid)
  else begin
    wv_dv_pkg::error_count++;
    $error("pready or tx_valid high while the block is in reset");
  end

  known_outputs_a :
  assert property (@(posedge clk) reset_seen && block_out_of_reset |-> !$isunknown(
      {tx_valid, pready}
  ))
  else begin
    wv_dv_pkg::error_count++;
    $error("tx_valid or pready unknown");
  end

  // apb requester rules
  setup_then_access_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      psel && !penable |=> psel && penable)
  else begin
    wv_dv_pkg::error_count++;
    $error("APB setup cycle not followed by an access cycle");
  end

  request_stable_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else begin
    wv_dv_pkg::error_count++;
    $error("APB request changed while waiting");
  end

  // apb completer rules
  response_known_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      psel && penable && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else begin
    wv_dv_pkg::error_count++;
    $error("APB response unknown");
  end

  // output frames: 16 consecutive words, indices 0 to 15
  frame_start_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      tx_valid && !$past(
      tx_valid
  ) |-> tx_data[63:60] == 4'd0)
  else begin
    wv_dv_pkg::error_count++;
    $error("tx frame does not start with word 0");
  end

  frame_continues_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      tx_valid && tx_data[63:60] != 4'd15 |=> tx_valid && tx_data[63:60] == $past(
      tx_data[63:60]
  ) + 4'd1)
  else begin
    wv_dv_pkg::error_count++;
    $error("tx frame interrupted or out of order");
  end

  frame_follows_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      tx_valid && tx_data[63:60] == 4'd15 |=> !tx_valid || tx_data[63:60] == 4'd0)
  else begin
    wv_dv_pkg::error_count++;
    $error("tx word after word 15 is not word 0 of a new frame");
  end

  tx_known_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      tx_valid |-> !$isunknown(
      {tx_data, tx_sideband}
  ))
  else begin
    wv_dv_pkg::error_count++;
    $error("tx word unknown");
  end

endmodule

bind wv_top wv_top_port_checker u_port_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .tx_valid   (tx_valid),
    .tx_data    (tx_data),
    .tx_sideband(tx_sideband),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .paddr      (paddr),
    .pwdata     (pwdata),
    .prdata     (prdata),
    .pready     (pready),
    .pslverr    (pslverr)
);
