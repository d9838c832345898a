module wv_back_end_formal
  import wv_pkg::*;
#(
    parameter int unsigned DELAY = LATENCY - 3
) (
    input logic     clk,
    input logic     rst_n,
    input logic     rst_sync_n,
    input raw_row_t rx_solver_row,
    input logic     rx_solver_rec_valid,
    input logic     framer_ctrl_frame_sent,
    input logic     tx_valid
);

  localparam logic [ROW_W-1:0] LAST_ROW = '1;

  logic             started = 1'b0;
  logic             row_open;
  logic [ROW_W-1:0] next_row;
  logic [DELAY-1:0] records;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // one reset at the start, then none
  always_comb begin
    assume (rst_n == started);
  end

  // The receiver's row stream as the receiver proof gives it: rows 0 to 15 of a tick in
  // consecutive cycles, and the record with row 15.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      row_open <= 1'b0;
      next_row <= '0;
    end else begin
      row_open <= rx_solver_row.valid && (rx_solver_row.row != LAST_ROW);
      next_row <= rx_solver_row.row + ROW_W'(1);
    end
  end

  always_comb begin
    if (!rst_sync_n) begin
      assume (!rx_solver_row.valid);
    end
    if (row_open) begin
      assume (rx_solver_row.valid && (rx_solver_row.row == next_row));
    end else if (rx_solver_row.valid) begin
      assume (rx_solver_row.row == '0);
    end
    assume (rx_solver_rec_valid == (rx_solver_row.valid && (rx_solver_row.row == LAST_ROW)));
  end

  // word 0 of a frame leaves exactly DELAY cycles after each record, and at no other time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records <= '0;
    end else begin
      records <= {records[DELAY-2:0], rx_solver_rec_valid};
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (framer_ctrl_frame_sent == records[DELAY-1]);
      if (framer_ctrl_frame_sent) begin
        assert (tx_valid);
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover (framer_ctrl_frame_sent && records[DELAY-1-NUM_ROWS]);
    end
  end

endmodule

bind wv_top wv_back_end_formal u_back_end_formal (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rst_sync_n            (rst_sync_n),
    .rx_solver_row         (rx_solver_row),
    .rx_solver_rec_valid   (rx_solver_rec_valid),
    .framer_ctrl_frame_sent(framer_ctrl_frame_sent),
    .tx_valid              (tx_valid)
);
