module wv_link_rx_formal
  import wv_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 align_lane_read_s2,
    input logic     [ROW_W-1:0] align_lane_row_s2,
    input raw_row_t             rx_solver_row,
    input logic                 rx_solver_rec_valid
);

  localparam logic [ROW_W-1:0] LAST_ROW = '1;

  logic             started = 1'b0;
  logic             last_read;
  logic             row_open;
  logic [ROW_W-1:0] next_row;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_read <= 1'b0;
      row_open  <= 1'b0;
      next_row  <= '0;
    end else begin
      last_read <= align_lane_read_s2 && (align_lane_row_s2 == LAST_ROW);
      row_open  <= rx_solver_row.valid && (rx_solver_row.row != LAST_ROW);
      next_row  <= rx_solver_row.row + ROW_W'(1);
    end
  end

  // the record leaves in the cycle after the read of row 15, together with row 15
  always_comb begin
    if (rst_n) begin
      assert (rx_solver_rec_valid == last_read);
      assert (rx_solver_rec_valid == (rx_solver_row.valid && (rx_solver_row.row == LAST_ROW)));
    end
  end

  // rows 0 to 15 of a tick in consecutive cycles
  always_comb begin
    if (rst_n) begin
      if (row_open) begin
        assert (rx_solver_row.valid && (rx_solver_row.row == next_row));
      end else if (rx_solver_row.valid) begin
        assert (rx_solver_row.row == '0);
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover (rx_solver_rec_valid);
    end
  end

endmodule

bind wv_link_rx wv_link_rx_formal u_link_rx_formal (
    .clk                (clk),
    .rst_n              (rst_n),
    .align_lane_read_s2 (align_lane_read_s2),
    .align_lane_row_s2  (align_lane_row_s2),
    .rx_solver_row      (rx_solver_row),
    .rx_solver_rec_valid(rx_solver_rec_valid)
);
