module wv_verdict_hold
  import wv_pkg::*;
#(
    parameter int unsigned DEPTH = 11
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      column_hold_valid_s4,
    input  logic                      column_hold_configured_s4,
    input  logic       [   ROW_W-1:0] column_hold_row_s4,
    input  tower_t     [NUM_COLS-1:0] column_hold_towers_s4,
    input  logic                      rx_hold_rec_valid,
    input  tick_rec_t                 solver_hold_rec,
    output tower_row_t                hold_engine_row,
    output tick_rec_t                 hold_engine_rec
);

  logic      [   DEPTH-1:0]               valid_q;
  logic      [   DEPTH-1:0][   ROW_W-1:0] row_q;
  tower_t    [   DEPTH-1:0][NUM_COLS-1:0] towers_q;

  tick_rec_t                              rec_q;
  tick_rec_t                              rec_now;
  logic      [NUM_COLS-1:0]               column_keep;

  // shift control, reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      row_q   <= '0;
    end else begin
      valid_q[0] <= column_hold_valid_s4;
      row_q[0]   <= column_hold_row_s4;
      for (int stage = 1; stage < DEPTH; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        row_q[stage]   <= row_q[stage-1];
      end
    end
  end

  // shift data, not reset
  always_ff @(posedge clk) begin
    if (column_hold_valid_s4) begin
      towers_q[0] <= column_hold_configured_s4 ? column_hold_towers_s4 : '0;
    end
    for (int stage = 1; stage < DEPTH; stage++) begin
      if (valid_q[stage-1]) begin
        towers_q[stage] <= towers_q[stage-1];
      end
    end
  end

  // tick record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q <= '0;
    end else if (rx_hold_rec_valid) begin
      rec_q <= solver_hold_rec;
    end
  end

  // the verdict arrives with row 0 at the exit, so row 0 takes the record straight from the receiver
  assign rec_now = rx_hold_rec_valid ? solver_hold_rec : rec_q;

  // The receiver holds its verdict register from row 0 to row 15 of a tick, so the mask reads it
  // directly. Neither the record select nor the row valid gates the towers, which keeps both off
  // the path into the window sums. Towers of an idle cycle carry no meaning.
  always_comb begin
    for (int col = 0; col < NUM_COLS; col++) begin
      column_keep[col] = !solver_hold_rec.lane_fail[col/COLS_PER_LANE];
    end
  end

  // masked exit
  always_comb begin
    hold_engine_row.valid = valid_q[DEPTH-1];
    hold_engine_row.row   = row_q[DEPTH-1];
    for (int col = 0; col < NUM_COLS; col++) begin
      hold_engine_row.towers[col] = column_keep[col] ? towers_q[DEPTH-1][col] : '0;
    end
  end

  assign hold_engine_rec = rec_now;

endmodule
