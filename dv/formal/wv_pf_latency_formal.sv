module wv_pf_latency_formal
  import wv_pkg::DATA_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_bdt_pkg::POSITION_W;
  import wv_bdt_pkg::slot_t;
  import wv_pf_pkg::*;
#(
    parameter int unsigned TRACK_WAIT = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              rst_sync_n,
    input logic                              rx_valid,
    input logic         [        DATA_W-1:0] rx_data,
    input logic                              rx_running,
    input logic         [    POSITION_W-1:0] rx_expect,
    input logic         [    POSITION_W-1:0] rx_start_max_index,
    input slot_t                             rx_slot_x1,
    input logic                              framer_start_r1,
    input charged_out_t                      charged_r7,
    input logic                              final_valid,
    input logic         [OBJECT_INDEX_W-1:0] final_index,
    input logic                              tx_valid,
    input logic         [        DATA_W-1:0] tx_data
);

  localparam int unsigned LATENCY = latency(TRACK_WAIT);
  localparam int unsigned START_AGE = TRACK_WAIT + 1;
  localparam int unsigned CHARGED_AGE = START_AGE + STAGE_CHARGED_OUT - 1;
  localparam int unsigned NEUTRAL_AGE = START_AGE + HANDOFF_CYCLE + 5;
  localparam int unsigned DUE_W = LATENCY + WORDS_PER_FRAME - 1;
  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(WORDS_PER_FRAME - 1);

  logic                      started = 1'b0;

  logic                      slot;
  logic                      slot_first;
  logic [    POSITION_W-1:0] slot_position;
  logic                      slot_taken;
  logic                      slot_last;
  logic [      POSITION_W:0] since_last_slot;

  logic [         DUE_W-1:0] due;
  logic                      word_due;
  logic [    POSITION_W-1:0] word_due_index;
  logic [    POSITION_W-1:0] tx_index;

  logic                      charged_due;
  logic [ TRACK_INDEX_W-1:0] charged_due_index;
  logic                      neutral_due;
  logic [OBJECT_INDEX_W-1:0] neutral_due_index;

  logic                      last_word_sent;
  logic                      started_on_last;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // reset at the start, and at any time after
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // calo frames on the pins
  wv_pf_lane_formal u_calo_lane (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .rx_valid          (rx_valid),
      .rx_index          (rx_data[DATA_W-1-:POSITION_W]),
      .rx_running        (rx_running),
      .rx_expect         (rx_expect),
      .rx_start_max_index(rx_start_max_index),
      .rx_slot_x1        (rx_slot_x1),
      .slot              (slot),
      .slot_first        (slot_first),
      .slot_position     (slot_position),
      .slot_taken        (slot_taken),
      .slot_last         (slot_last),
      .since_last_slot   (since_last_slot)
  );

  // output word w of the frame with word-15 slot c is due in cycle c + L + w
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      due <= '0;
    end else begin
      due <= {due[DUE_W-2:0], slot_last};
    end
  end

  always_comb begin
    word_due       = 1'b0;
    word_due_index = '0;
    for (int word = 0; word < WORDS_PER_FRAME; word++) begin
      if (due[LATENCY-1+word]) begin
        word_due       = 1'b1;
        word_due_index = POSITION_W'(word);
      end
    end
  end

  assign tx_index = tx_data[DATA_W-1-:POSITION_W];

  // word w of a frame leaves in cycle c + L + w, and nothing else leaves
  always_comb begin
    if (!rst_sync_n) begin
      assert (!tx_valid);
    end else begin
      assert (tx_valid == word_due);
      assert (!tx_valid || (tx_index == word_due_index));
    end
  end

  // The framer's inputs come when the framer's own proof assumes them: the start pulse in
  // p + 1, charged candidate j in p + 7 + j and neutral candidate i in p + 28 + i.
  always_comb begin
    charged_due = 1'b0;
    charged_due_index = '0;
    for (int track = 0; track < NUM_TRACKS; track++) begin
      if (due[CHARGED_AGE+track]) begin
        charged_due = 1'b1;
        charged_due_index = TRACK_INDEX_W'(track);
      end
    end

    neutral_due = 1'b0;
    neutral_due_index = '0;
    for (int object = 0; object < NUM_OBJECTS; object++) begin
      if (due[NEUTRAL_AGE+object]) begin
        neutral_due = 1'b1;
        neutral_due_index = OBJECT_INDEX_W'(object);
      end
    end
  end

  always_comb begin
    if (rst_sync_n) begin
      assert (framer_start_r1 == due[START_AGE]);
      assert (charged_r7.valid == charged_due);
      assert (!charged_due || (charged_r7.index == charged_due_index));
      assert (final_valid == neutral_due);
      assert (!neutral_due || (final_index == neutral_due_index));
    end
  end

  // Frames never overlap on the pins, so their output words cannot either. The gap between
  // word-15 slots is stated in full, so that it holds by induction.
  always_comb begin
    if (rst_sync_n) begin
      for (int age = 0; age < WORDS_PER_FRAME - 1; age++) begin
        assert (due[age] == (since_last_slot == (POSITION_W + 1)'(age + 1)));
      end
      for (int age = 0; age < DUE_W; age++) begin
        for (int later = age + 1; later < DUE_W; later++) begin
          if (later < age + WORDS_PER_FRAME) begin
            assert (!(due[age] && due[later]));
          end
        end
      end
    end
  end

  // reachability, frames back to back and a frame started on its word 15
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      last_word_sent  <= 1'b0;
      started_on_last <= 1'b0;
    end else begin
      last_word_sent <= tx_valid && (tx_index == LAST_POSITION);
      if (slot_first) begin
        started_on_last <= slot_position == LAST_POSITION;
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

bind wv_pf_top wv_pf_latency_formal #(
    .TRACK_WAIT(TRACK_WAIT)
) u_latency_formal (
    .clk               (clk),
    .rst_n             (rst_n),
    .rst_sync_n        (rst_sync_n),
    .rx_valid          (calo_rx_valid),
    .rx_data           (calo_rx_data),
    .rx_running        (u_calo_rx.running_x0),
    .rx_expect         (u_calo_rx.expect_x0),
    .rx_start_max_index(u_calo_rx.start_max_index_x0),
    .rx_slot_x1        (calo_rx_slot_x1),
    .framer_start_r1   (front_framer_start_r1),
    .charged_r7        (core_framer_charged_r7),
    .final_valid       (final_framer_valid),
    .final_index       (final_framer_index),
    .tx_valid          (tx_valid),
    .tx_data           (tx_data)
);
