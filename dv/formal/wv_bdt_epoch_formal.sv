module wv_bdt_epoch_formal
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_pkg::EPOCH_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pkg::SB_CRC_FIRST;
  import wv_bdt_pkg::*;
#(
    parameter  int unsigned TREE_DEPTH       = 1,
    localparam int unsigned COPY_LINE_LENGTH = stage_leaf(TREE_DEPTH) - STAGE_RX
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rst_sync_n,
    input logic                          rx_valid,
    input logic   [          DATA_W-1:0] rx_data,
    input logic                          rx_running,
    input logic   [      POSITION_W-1:0] rx_expect,
    input logic   [      POSITION_W-1:0] rx_start_max_index,
    input slot_t                         rx_slot_x1,
    input logic                          tx_valid,
    input logic   [          DATA_W-1:0] tx_data,
    input logic   [      SIDEBAND_W-1:0] tx_sideband,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic   [      APB_ADDR_W-1:0] paddr,
    input logic   [      APB_DATA_W-1:0] pwdata,
    input logic                          pready,
    input logic                          pslverr,
    input epoch_t                        store_epoch,
    input logic                          store_configured,
    input logic                          store_busy,
    input logic                          commit_pending,
    input logic   [COPY_LINE_LENGTH-1:0] copy_line
);

  localparam int unsigned AGE_W = $clog2(LATENCY + WORDS_PER_FRAME);
  localparam logic [POSITION_W-1:0] EPOCH_WORD = POSITION_W'(RESULT_SUMMARY_FIRST);
  localparam logic [POSITION_W-1:0] UNCONFIGURED_WORD =
      POSITION_W'(SB_CRC_FIRST - 1 - FLAG_UNCONFIGURED / SIDEBAND_W);
  localparam int unsigned UNCONFIGURED_BIT = FLAG_UNCONFIGURED % SIDEBAND_W;
  localparam logic [POSITION_W-1:0] EG_WORD = POSITION_W'(EG_FIRST);

  logic                    started = 1'b0;

  // left undriven, so the solver picks it freely in every cycle
  logic                    follow_now;

  logic                    slot;
  logic                    slot_first;
  logic   [POSITION_W-1:0] slot_position;
  logic                    slot_taken;
  logic                    slot_last;
  logic                    word_due;
  logic   [POSITION_W-1:0] word_due_index;

  logic                    commit_access;
  epoch_t                  commits;
  logic                    configured;
  epoch_t                  frame_epoch;
  logic                    frame_configured;

  logic                    following;
  logic   [     AGE_W-1:0] age;
  epoch_t                  followed_epoch;
  logic                    followed_configured;
  logic   [POSITION_W-1:0] tx_index;
  logic                    checking;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // frames on the rx pins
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
      .tx_index          (tx_data[DATA_W-1-:POSITION_W]),
      .slot              (slot),
      .slot_first        (slot_first),
      .slot_position     (slot_position),
      .slot_taken        (slot_taken),
      .slot_last         (slot_last),
      .word_due          (word_due),
      .word_due_index    (word_due_index)
  );

  // commits and frame epochs
  wv_bdt_commits_formal #(
      .COPY_LINE_LENGTH(COPY_LINE_LENGTH)
  ) u_commits (
      .clk             (clk),
      .rst_sync_n      (rst_sync_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .slot_first      (slot_first),
      .store_epoch     (store_epoch),
      .store_configured(store_configured),
      .store_busy      (store_busy),
      .commit_pending  (commit_pending),
      .copy_line       (copy_line),
      .commit_access   (commit_access),
      .commits         (commits),
      .configured      (configured),
      .frame_epoch     (frame_epoch),
      .frame_configured(frame_configured)
  );

  // one frame, chosen freely at its word-15 slot, is followed to the tx pins
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      following <= 1'b0;
      age       <= '0;
    end else if (!following && slot_last && follow_now) begin
      following <= 1'b1;
      age       <= AGE_W'(1);
    end else if (following) begin
      following <= age != AGE_W'(LATENCY + WORDS_PER_FRAME - 1);
      age       <= age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!following && slot_last && follow_now) begin
      followed_epoch      <= frame_epoch;
      followed_configured <= frame_configured;
    end
  end

  // the output frame carries its epoch, and an unconfigured frame carries only zero results
  assign tx_index = tx_data[DATA_W-1-:POSITION_W];
  assign checking = rst_sync_n && following && (age >= AGE_W'(LATENCY));

  always_comb begin
    if (checking) begin
      assert (tx_valid && (tx_index == POSITION_W'(age - AGE_W'(LATENCY))));
      if (tx_index == EPOCH_WORD) begin
        assert (tx_data[SUMMARY_LSB+EPOCH_LSB+:EPOCH_W] == followed_epoch);
      end
      if (tx_index == UNCONFIGURED_WORD) begin
        assert (tx_sideband[UNCONFIGURED_BIT] == !followed_configured);
      end
      if (!followed_configured && (tx_index >= EG_WORD)) begin
        assert (tx_data[EG_RESULT_LSB+:RESULT_W] == '0);
      end
      if (!followed_configured && (tx_index >= EPOCH_WORD) && (tx_index < EG_WORD)) begin
        assert (tx_data[SUMMARY_LSB+:2*RESULT_W] == '0);
      end
    end
  end

  // reachability, the epoch of the second commit on the pins
  always_comb begin
    if (checking) begin
      cover ((tx_index == EPOCH_WORD) && followed_configured && (followed_epoch == epoch_t'(2)));
    end
  end

endmodule

bind wv_bdt_top wv_bdt_epoch_formal #(
    .TREE_DEPTH(TREE_DEPTH)
) u_epoch_formal (
    .clk(clk),
    .rst_n(rst_n),
    .rst_sync_n(rst_sync_n),
    .rx_valid(rx_valid),
    .rx_data(rx_data),
    .rx_running(u_frame_rx.running_x0),
    .rx_expect(u_frame_rx.expect_x0),
    .rx_start_max_index(u_frame_rx.start_max_index_x0),
    .rx_slot_x1(rx_slot_x1),
    .tx_valid(tx_valid),
    .tx_data(tx_data),
    .tx_sideband(tx_sideband),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .store_epoch(store_epoch),
    .store_configured(store_configured),
    .store_busy(store_ctrl_busy),
    .commit_pending(u_model_store.commit_pending),
    .copy_line(u_model_store.copy_line)
);
