module wv_pf_lane_formal
  import wv_pkg::WORDS_PER_FRAME;
  import wv_bdt_pkg::POSITION_W;
  import wv_bdt_pkg::slot_t;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   rx_valid,
    input  logic  [POSITION_W-1:0] rx_index,
    input  logic                   rx_running,
    input  logic  [POSITION_W-1:0] rx_expect,
    input  logic  [POSITION_W-1:0] rx_start_max_index,
    input  slot_t                  rx_slot_x1,
    output logic                   slot,
    output logic                   slot_first,
    output logic  [POSITION_W-1:0] slot_position,
    output logic                   slot_taken,
    output logic                   slot_last,
    output logic  [  POSITION_W:0] since_last_slot
);

  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(WORDS_PER_FRAME - 1);
  localparam logic [POSITION_W:0] NO_FRAME_BEFORE = (POSITION_W + 1)'(WORDS_PER_FRAME);

  logic                  running;
  logic [POSITION_W-1:0] next_position;

  logic                  slot_x1;
  logic                  slot_first_x1;
  logic [POSITION_W-1:0] slot_position_x1;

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
      assert (!running || (since_last_slot > {1'b0, next_position}));
    end
  end

endmodule
