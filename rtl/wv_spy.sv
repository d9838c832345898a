module wv_spy
  import wv_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        ctrl_spy_arm,
    input  logic       [ SPY_SRC_W-1:0] ctrl_spy_source,
    input  logic       [           2:0] ctrl_spy_frames,
    input  logic                        ctrl_spy_read,
    input  logic       [SPY_ADDR_W-1:0] ctrl_spy_read_addr,
    input  logic                        rx_spy_valid,
    input  logic       [     ROW_W-1:0] rx_spy_row,
    input  lane_word_t [ NUM_LANES-1:0] rx_spy_words,
    input  logic                        tx_spy_valid,
    input  logic       [    DATA_W-1:0] tx_spy_data,
    input  logic       [SIDEBAND_W-1:0] tx_spy_sideband,
    output logic                        spy_ctrl_busy,
    output logic                        spy_ctrl_done,
    output lane_word_t                  spy_ctrl_rdata
);

  localparam logic [ROW_W-1:0] LAST_WORD = ROW_W'(WORDS_PER_FRAME - 1);

  logic                        arm_s1;
  logic       [ SPY_SRC_W-1:0] capture_source;
  logic       [           2:0] capture_frames;
  logic                        capture_active;
  logic       [SPY_ADDR_W-1:0] capture_addr;

  logic       [ SPY_SRC_W-1:0] stream_source_s0;
  logic                        stream_valid_s0;
  logic                        stream_start_s0;
  lane_word_t                  stream_word_s0;
  logic                        stream_valid_s1;
  logic                        stream_start_s1;
  lane_word_t                  stream_word_s1;

  logic                        capture_write_s1;
  logic                        capture_last_s1;
  logic                        apb_read;
  logic                        ram_enable;
  logic       [SPY_ADDR_W-1:0] ram_addr;
  lane_word_t                  ram_rdata;

  // source and length are taken from the register in the cycle after arm
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_s1 <= 1'b0;
    end else begin
      arm_s1 <= ctrl_spy_arm;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_source <= '0;
      capture_frames <= '0;
    end else if (arm_s1) begin
      capture_source <= ctrl_spy_source;
      capture_frames <= ctrl_spy_frames;
    end
  end

  assign stream_source_s0 = arm_s1 ? ctrl_spy_source : capture_source;

  // stream select
  always_comb begin
    stream_valid_s0 = 1'b0;
    stream_start_s0 = 1'b0;
    stream_word_s0  = rx_spy_words[stream_source_s0[LANE_W-1:0]];
    if (stream_source_s0 < SPY_SRC_W'(NUM_LANES)) begin
      stream_valid_s0 = rx_spy_valid;
      stream_start_s0 = rx_spy_row == '0;
    end else if (stream_source_s0 == SPY_SRC_TX) begin
      stream_valid_s0 = tx_spy_valid;
      stream_start_s0 = tx_spy_data[WORD_INDEX_LSB+:ROW_W] == '0;
      stream_word_s0  = '{data: tx_spy_data, sideband: tx_spy_sideband};
    end
  end

  // stream register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_s1 <= 1'b0;
    end else begin
      stream_valid_s1 <= stream_valid_s0 && spy_ctrl_busy && !ctrl_spy_arm;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_valid_s0) begin
      stream_start_s1 <= stream_start_s0;
      stream_word_s1  <= stream_word_s0;
    end
  end

  // capture
  // The word presented in the cycle before an arm is still written, because the write takes
  // effect at the end of the arm's access cycle. The arm keeps the address and the flags.
  assign capture_write_s1 = stream_valid_s1 && spy_ctrl_busy && (capture_active || stream_start_s1);
  assign capture_last_s1 = capture_addr == {capture_frames, LAST_WORD};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spy_ctrl_busy  <= 1'b0;
      spy_ctrl_done  <= 1'b0;
      capture_active <= 1'b0;
    end else if (ctrl_spy_arm) begin
      spy_ctrl_busy  <= 1'b1;
      spy_ctrl_done  <= 1'b0;
      capture_active <= 1'b0;
    end else if (capture_write_s1) begin
      spy_ctrl_busy  <= !capture_last_s1;
      spy_ctrl_done  <= capture_last_s1;
      capture_active <= !capture_last_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_addr <= '0;
    end else if (ctrl_spy_arm) begin
      capture_addr <= '0;
    end else if (capture_write_s1) begin
      capture_addr <= capture_addr + 1'b1;
    end
  end

  // ram port, capture first
  assign apb_read   = ctrl_spy_read && !spy_ctrl_busy;
  assign ram_enable = capture_write_s1 || apb_read;
  assign ram_addr   = capture_write_s1 ? capture_addr : ctrl_spy_read_addr;

  wv_ram_sp #(
      .DEPTH(SPY_DEPTH),
      .WIDTH(SPY_WIDTH)
  ) u_ram (
      .clk         (clk),
      .enable      (ram_enable),
      .write_enable(capture_write_s1),
      .addr        (ram_addr),
      .wdata       (stream_word_s1),
      .rdata       (ram_rdata)
  );

  assign spy_ctrl_rdata = ram_rdata;

endmodule
