module wv_bdt_latency_formal
  import wv_pkg::DATA_W;
  import wv_bdt_pkg::POSITION_W;
  import wv_bdt_pkg::slot_t;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rst_sync_n,
    input logic                   rx_valid,
    input logic  [    DATA_W-1:0] rx_data,
    input logic                   rx_running,
    input logic  [POSITION_W-1:0] rx_expect,
    input logic  [POSITION_W-1:0] rx_start_max_index,
    input slot_t                  rx_slot_x1,
    input logic                   tx_valid,
    input logic  [    DATA_W-1:0] tx_data
);

  logic                  started = 1'b0;

  logic                  slot;
  logic                  slot_first;
  logic [POSITION_W-1:0] slot_position;
  logic                  slot_taken;
  logic                  slot_last;
  logic                  word_due;
  logic [POSITION_W-1:0] word_due_index;

  logic [POSITION_W-1:0] tx_index;
  logic                  last_word_sent;
  logic                  started_on_last;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // reset at the start, and at any time after
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // frames on the rx pins, and the check that each leaves when it is due
  wv_bdt_slots_formal u_slots (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .rx_valid          (rx_valid),
      .rx_index          (rx_data[DATA_W-1-:POSITION_W]),
      .rx_running        (rx_running),
      .rx_expect         (rx_expect),
      .rx_start_max_index(rx_start_max_index),
      .rx_slot_x1        (rx_slot_x1),
      .tx_valid          (tx_valid),
      .tx_index          (tx_index),
      .slot              (slot),
      .slot_first        (slot_first),
      .slot_position     (slot_position),
      .slot_taken        (slot_taken),
      .slot_last         (slot_last),
      .word_due          (word_due),
      .word_due_index    (word_due_index)
  );

  assign tx_index = tx_data[DATA_W-1-:POSITION_W];

  // reachability, frames back to back and a frame started on its word 15
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      last_word_sent  <= 1'b0;
      started_on_last <= 1'b0;
    end else begin
      last_word_sent <= tx_valid && (tx_index == '1);
      if (slot_first) begin
        started_on_last <= slot_position == '1;
      end
    end
  end

  always_comb begin
    if (rst_sync_n) begin
      cover (tx_valid && (tx_index == '0) && last_word_sent);
      cover (tx_valid && (tx_index == '0) && started_on_last);
    end
  end

endmodule

bind wv_bdt_top wv_bdt_latency_formal u_latency_formal (
    .clk               (clk),
    .rst_n             (rst_n),
    .rst_sync_n        (rst_sync_n),
    .rx_valid          (rx_valid),
    .rx_data           (rx_data),
    .rx_running        (u_frame_rx.running_x0),
    .rx_expect         (u_frame_rx.expect_x0),
    .rx_start_max_index(u_frame_rx.start_max_index_x0),
    .rx_slot_x1        (rx_slot_x1),
    .tx_valid          (tx_valid),
    .tx_data           (tx_data)
);
