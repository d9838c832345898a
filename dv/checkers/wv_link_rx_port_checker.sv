module wv_link_rx_port_checker
  import wv_pkg::*;
#(
    parameter int unsigned MAX_TICK_CYCLES = 2 * WORDS_PER_FRAME - 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input raw_row_t                     rx_solver_row,
    input logic                         rx_solver_rec_valid,
    input tick_rec_t                    rx_solver_rec,
    input align_state_e                 rx_ctrl_state,
    input logic         [NUM_LANES-1:0] rx_ctrl_in_sync,
    input lane_events_t [NUM_LANES-1:0] rx_ctrl_lane_events,
    input logic                         rx_ctrl_adopt,
    input logic                         rx_ctrl_stretch,
    input logic                         rx_spy_valid,
    input logic         [    ROW_W-1:0] rx_spy_row
);

  // cycles since the last tick record while running
  logic                                 record_seen;
  logic [$clog2(MAX_TICK_CYCLES+2)-1:0] record_gap;
  logic [                          1:0] idle_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_seen <= 1'b0;
      record_gap  <= '0;
    end else if (rx_ctrl_state != ALIGN_RUN) begin
      record_seen <= 1'b0;
      record_gap  <= '0;
    end else if (rx_solver_rec_valid) begin
      record_seen <= 1'b1;
      record_gap  <= '0;
    end else if (record_seen && record_gap <= MAX_TICK_CYCLES) begin
      record_gap <= record_gap + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_cycles <= '0;
    end else if (rx_ctrl_state != ALIGN_IDLE) begin
      idle_cycles <= '0;
    end else if (idle_cycles != 2'd3) begin
      idle_cycles <= idle_cycles + 1'b1;
    end
  end

  // every tick leaves a record
  a_record_every_tick :
  assert property (@(posedge clk) disable iff (!rst_n) record_gap <= MAX_TICK_CYCLES);

  // rows leave in order and the record comes with row 15
  a_record_with_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_rec_valid |->
      rx_solver_row.valid && rx_solver_row.row == ROW_W'(WORDS_PER_FRAME - 1));

  a_rows_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_row.valid && rx_solver_row.row != ROW_W'(WORDS_PER_FRAME - 1)
      |=> rx_solver_row.valid && rx_solver_row.row == $past(
      rx_solver_row.row
  ) + 1'b1);

  a_tick_starts_at_row_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_row.valid && rx_solver_row.row == ROW_W'(WORDS_PER_FRAME - 1)
      |=> !rx_solver_row.valid || rx_solver_row.row == '0);

  a_spy_follows_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_spy_valid == rx_solver_row.valid && (!rx_spy_valid || rx_spy_row == rx_solver_row.row));

  a_record_has_no_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_rec_valid |-> rx_solver_rec.epoch == '0 && !rx_solver_rec.configured);

  a_failing_lanes_cover_oos :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_rec_valid |-> (rx_solver_rec.out_of_sync & ~rx_solver_rec.lane_fail) == '0);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_state inside {ALIGN_IDLE, ALIGN_COLLECT, ALIGN_RUN});

  a_idle_no_lane_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_cycles == 2'd3 |-> rx_ctrl_in_sync == '0);

  a_no_rows_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_cycles == 2'd3 |-> !rx_solver_row.valid);

  // events are single-cycle pulses
  a_adopt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rx_ctrl_adopt |=> !rx_ctrl_adopt);

  a_stretch_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rx_ctrl_stretch |=> !rx_ctrl_stretch);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_event_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_ctrl_lane_events[lane] != '0 |=> (rx_ctrl_lane_events[lane] & $past(
        rx_ctrl_lane_events[lane]
    )) == '0);
  end

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        rx_solver_row.valid,
        rx_solver_rec_valid,
        rx_ctrl_state,
        rx_ctrl_in_sync,
        rx_ctrl_lane_events,
        rx_ctrl_adopt,
        rx_ctrl_stretch,
        rx_spy_valid
      }
  ));

endmodule

bind wv_link_rx wv_link_rx_port_checker u_port_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .rx_solver_row      (rx_solver_row),
    .rx_solver_rec_valid(rx_solver_rec_valid),
    .rx_solver_rec      (rx_solver_rec),
    .rx_ctrl_state      (rx_ctrl_state),
    .rx_ctrl_in_sync    (rx_ctrl_in_sync),
    .rx_ctrl_lane_events(rx_ctrl_lane_events),
    .rx_ctrl_adopt      (rx_ctrl_adopt),
    .rx_ctrl_stretch    (rx_ctrl_stretch),
    .rx_spy_valid       (rx_spy_valid),
    .rx_spy_row         (rx_spy_row)
);
