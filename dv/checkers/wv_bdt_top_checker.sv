module wv_bdt_top_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        rx_valid,
    input logic [ 3:0] rx_index,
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

  localparam int unsigned LATENCY = 11;
  localparam int unsigned WORDS = 16;
  localparam int unsigned POSITION_W = 4;
  localparam int unsigned DUE_W = LATENCY + WORDS - 1;
  localparam logic [POSITION_W:0] NO_FRAME_BEFORE = 5'(WORDS);
  localparam logic [POSITION_W-1:0] LAST_POSITION = 4'(WORDS - 1);

  // the block is out of reset from the second rising edge after rst_n rises
  logic [1:0] release_count;
  logic       block_out_of_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_count <= 2'd0;
    else if (release_count != 2'd2) release_count <= release_count + 2'd1;
  end

  assign block_out_of_reset = rst_n && release_count == 2'd2;

  // checks start once a clock edge has seen reset
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // frame slots from the rx pins
  logic                  running;
  logic [POSITION_W-1:0] running_position;
  logic [  POSITION_W:0] since_last_slot;
  logic                  frame_start;
  logic [POSITION_W-1:0] slot_position;
  logic                  last_slot;

  assign frame_start = block_out_of_reset && !running && rx_valid &&
      ({1'b0, rx_index} < since_last_slot);
  assign slot_position = running ? running_position : rx_index;
  assign last_slot = (running || frame_start) && slot_position == LAST_POSITION;

  // bit i is set in the cycle i + 1 after a word-15 slot
  logic [DUE_W-1:0] due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      running_position <= '0;
      since_last_slot <= NO_FRAME_BEFORE;
      due <= '0;
    end else if (!block_out_of_reset) begin
      running <= 1'b0;
      running_position <= '0;
      since_last_slot <= NO_FRAME_BEFORE;
      due <= '0;
    end else begin
      running <= (running || frame_start) && !last_slot;
      running_position <= slot_position + 1'b1;
      if (last_slot) since_last_slot <= 5'd1;
      else if (since_last_slot != NO_FRAME_BEFORE) since_last_slot <= since_last_slot + 1'b1;
      due <= {due[DUE_W-2:0], last_slot};
    end
  end

  // output word expected in this cycle and its index
  logic                  word_due;
  logic [POSITION_W-1:0] word_due_index;

  always_comb begin
    word_due = 1'b0;
    word_due_index = '0;
    for (int unsigned w = 0; w < WORDS; w++) begin
      if (due[LATENCY-1+w]) begin
        word_due = 1'b1;
        word_due_index = POSITION_W'(w);
      end
    end
  end

  // quiet in reset
  quiet_in_reset_a :
  assert property (@(posedge clk) reset_seen && !block_out_of_reset |-> !pready && !tx_valid)
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("pready or tx_valid high while the block is in reset");
  end

  known_outputs_a :
  assert property (@(posedge clk) reset_seen && block_out_of_reset |-> !$isunknown(
      {tx_valid, pready, pslverr}
  ))
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("tx_valid, pready or pslverr unknown");
  end

  // fixed latency
  fixed_latency_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      tx_valid == word_due)
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("tx_valid %b, a frame word %s due %0d cycles after a word-15 slot", tx_valid,
           word_due ? "is" : "is not", LATENCY);
  end

  due_word_index_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      tx_valid && word_due |-> tx_data[63:60] == word_due_index)
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("tx word index %0d, expected %0d", tx_data[63:60], word_due_index);
  end

  // output frame order
  frame_start_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      tx_valid && !$past(
      tx_valid
  ) |-> tx_data[63:60] == 4'd0)
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("tx frame does not start with word 0");
  end

  frame_continues_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      tx_valid && tx_data[63:60] != 4'd15 |=> tx_valid && tx_data[63:60] == $past(
      tx_data[63:60]
  ) + 4'd1)
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("tx frame interrupted or out of order");
  end

  frame_follows_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      tx_valid && tx_data[63:60] == 4'd15 |=> !tx_valid || tx_data[63:60] == 4'd0)
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("tx word after word 15 is not word 0 of a new frame");
  end

  tx_known_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      tx_valid |-> !$isunknown(
      {tx_data, tx_sideband}
  ))
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("tx word unknown");
  end

  // apb completer
  response_in_access_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      pready || pslverr |-> psel && penable)
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("pready or pslverr outside an APB access phase");
  end

  response_known_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      psel && penable && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("APB response unknown");
  end

  // apb requester rules, which the bench keeps
  setup_then_access_a :
  assert property (@(posedge clk) disable iff (!reset_seen || !block_out_of_reset)
      psel && !penable |=> psel && penable)
  else begin
    wv_bdt_dv_pkg::error_count++;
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
    wv_bdt_dv_pkg::error_count++;
    $error("APB request changed while waiting");
  end

endmodule

bind wv_bdt_top wv_bdt_top_checker u_top_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .rx_valid   (rx_valid),
    .rx_index   (rx_data[63:60]),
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
