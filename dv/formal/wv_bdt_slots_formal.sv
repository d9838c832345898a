module wv_bdt_slots_formal
  import wv_pkg::WORDS_PER_FRAME;
  import wv_bdt_pkg::POSITION_W;
  import wv_bdt_pkg::LATENCY;
  import wv_bdt_pkg::slot_t;
#(
    parameter bit OUTPUT_CHECKS = 1'b1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   rx_valid,
    input  logic  [POSITION_W-1:0] rx_index,
    input  logic                   rx_running,
    input  logic  [POSITION_W-1:0] rx_expect,
    input  logic  [POSITION_W-1:0] rx_start_max_index,
    input  slot_t                  rx_slot_x1,
    input  logic                   tx_valid,
    input  logic  [POSITION_W-1:0] tx_index,
    output logic                   slot,
    output logic                   slot_first,
    output logic  [POSITION_W-1:0] slot_position,
    output logic                   slot_taken,
    output logic                   slot_last,
    output logic                   word_due,
    output logic  [POSITION_W-1:0] word_due_index
);

  localparam logic [POSITION_W-1:0] LAST_POSITION = '1;
  localparam logic [POSITION_W:0] NO_FRAME_BEFORE = (POSITION_W + 1)'(LAST_POSITION) + 1'b1;
  localparam int unsigned DUE_W = LATENCY + WORDS_PER_FRAME - 1;

  logic                       running;
  logic [     POSITION_W-1:0] next_position;
  logic [       POSITION_W:0] since_last_slot;

  logic [          DUE_W-1:0] due;
  logic [WORDS_PER_FRAME-1:0] due_words;

  logic                       slot_x1;
  logic                       slot_first_x1;
  logic [     POSITION_W-1:0] slot_position_x1;

  // A word with index k starts a frame when its word-0 slot, k cycles back, lies after the last
  // word-15 slot.
  assign slot_first = rst_n && !running && rx_valid && ({1'b0, rx_index} < since_last_slot);
  assign slot = running || slot_first;
  assign slot_position = running ? next_position : rx_index;
  assign slot_taken = slot_first || (running && rx_valid && (rx_index == next_position));
  assign slot_last = slot && (slot_position == LAST_POSITION);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running         <= 1'b0;
      next_position   <= '0;
      since_last_slot <= NO_FRAME_BEFORE;
    end else begin
      running       <= slot && !slot_last;
      next_position <= slot_position + 1'b1;
      if (slot_last) begin
        since_last_slot <= 1;
      end else if (since_last_slot != NO_FRAME_BEFORE) begin
        since_last_slot <= since_last_slot + 1'b1;
      end
    end
  end

  // The receiver follows the frames defined here, up to its input register. Every proof
  // carries this, so that an induction step starts from a receiver that matches the model.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_x1          <= 1'b0;
      slot_first_x1    <= 1'b0;
      slot_position_x1 <= '0;
    end else begin
      slot_x1          <= slot;
      slot_first_x1    <= slot_first;
      slot_position_x1 <= slot_position;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (rx_running == running);
      assert (!running || (rx_expect == next_position));
      assert ({1'b0, rx_start_max_index} == since_last_slot - 1'b1);
      assert (rx_slot_x1.in_frame == slot_x1);
      assert (!slot_x1 || ((rx_slot_x1.first == slot_first_x1) &&
                           (rx_slot_x1.position == slot_position_x1)));
    end
  end

  // output word w of the frame with word-15 slot c is due in cycle c + L + w
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due <= '0;
    end else begin
      due <= {due[DUE_W-2:0], slot_last};
    end
  end

  assign due_words = due[DUE_W-1-:WORDS_PER_FRAME];

  always_comb begin
    word_due       = 1'b0;
    word_due_index = '0;
    for (int word = 0; word < WORDS_PER_FRAME; word++) begin
      if (due_words[word]) begin
        word_due       = 1'b1;
        word_due_index = POSITION_W'(word);
      end
    end
  end

  // word w of a frame leaves in cycle c + L + w, and nothing else leaves
  if (OUTPUT_CHECKS) begin : g_output
    always_comb begin
      if (!rst_n) begin
        assert (!tx_valid);
      end else begin
        assert (tx_valid == word_due);
        assert (!tx_valid || (tx_index == word_due_index));
      end
    end
  end

  // Frames never overlap on the pins, so their output words cannot either. The gap between
  // word-15 slots is stated in full, so that it holds by induction.
  always_comb begin
    if (rst_n) begin
      assert (!running || (since_last_slot > {1'b0, next_position}));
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

endmodule
