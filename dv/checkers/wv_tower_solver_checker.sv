module wv_tower_solver_checker
  import wv_pkg::*;
#(
    parameter int unsigned DELAY = 15
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rx_row_valid,
    input logic         [  ROW_W-1:0] rx_row_index,
    input logic                       rx_solver_rec_valid,
    input align_state_e               rx_solver_state,
    input logic                       ctrl_solver_commit,
    input logic                       commit_copy,
    input logic                       solver_ctrl_pending,
    input logic                       solver_ctrl_copy,
    input logic         [EPOCH_W-1:0] solver_ctrl_epoch,
    input logic                       solver_ctrl_configured,
    input tower_row_t                 hold_engine_row,
    input tick_rec_t                  hold_engine_rec
);

  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(NUM_ROWS - 1);

  logic                          row_in_valid;
  logic                          row_in_last;
  logic [  ROW_W:0]              rows_while_pending;

  logic [DELAY-1:0]              shadow_valid;
  logic [DELAY-1:0][  ROW_W-1:0] shadow_row;
  logic [DELAY-1:0][EPOCH_W-1:0] shadow_epoch;
  logic [DELAY-1:0]              shadow_configured;

  assign row_in_valid = rx_row_valid;
  assign row_in_last  = rx_row_valid && (rx_row_index == LAST_ROW);

  // rows passing the coefficient stage while a commit waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_while_pending <= '0;
    end else if (!solver_ctrl_pending || commit_copy) begin
      rows_while_pending <= '0;
    end else if (row_in_valid) begin
      rows_while_pending <= rows_while_pending + 1'b1;
    end
  end

  // set used by each row, carried to the exit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid      <= '0;
      shadow_row        <= '0;
      shadow_epoch      <= '0;
      shadow_configured <= '0;
    end else begin
      shadow_valid[0]      <= row_in_valid;
      shadow_row[0]        <= rx_row_index;
      shadow_epoch[0]      <= solver_ctrl_epoch;
      shadow_configured[0] <= solver_ctrl_configured;
      for (int stage = 1; stage < DELAY; stage++) begin
        shadow_valid[stage]      <= shadow_valid[stage-1];
        shadow_row[stage]        <= shadow_row[stage-1];
        shadow_epoch[stage]      <= shadow_epoch[stage-1];
        shadow_configured[stage] <= shadow_configured[stage-1];
      end
    end
  end

  // commit handshake
  a_request_pends :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_solver_commit |=> solver_ctrl_pending);

  a_no_request_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_solver_commit |-> !solver_ctrl_pending || commit_copy);

  a_pending_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      !solver_ctrl_pending && !ctrl_solver_commit |=> !solver_ctrl_pending);

  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_ctrl_pending && !commit_copy |=> solver_ctrl_pending);

  a_copy_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_copy |-> solver_ctrl_pending);

  a_copy_clears_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_copy && !ctrl_solver_commit |=> !solver_ctrl_pending);

  // copy only between ticks or out of run
  a_copy_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_copy |-> row_in_last || (rx_solver_state != ALIGN_RUN && !row_in_valid));

  a_copy_out_of_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      solver_ctrl_pending && rx_solver_state != ALIGN_RUN && !row_in_valid |-> commit_copy);

  a_pending_within_tick :
  assert property (@(posedge clk) disable iff (!rst_n) rows_while_pending <= {1'b0, LAST_ROW});

  // epoch and configured
  a_epoch_steps :
  assert property (@(posedge clk) disable iff (!rst_n) commit_copy |=> solver_ctrl_epoch == $past(
      solver_ctrl_epoch
  ) + 1'b1 && solver_ctrl_configured);

  a_epoch_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_copy |=> $stable(
      solver_ctrl_epoch
  ) && $stable(
      solver_ctrl_configured
  ));

  // constant hold delay, one set per tick
  a_rec_with_last_row :
  assert property (@(posedge clk) disable iff (!rst_n) rx_solver_rec_valid |-> row_in_last);

  a_delay_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_engine_row.valid == shadow_valid[DELAY-1]);

  a_delay_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_engine_row.valid |-> hold_engine_row.row == shadow_row[DELAY-1]);

  a_row_set_matches_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_engine_row.valid |-> hold_engine_rec.epoch == shadow_epoch[DELAY-1]
      && hold_engine_rec.configured == shadow_configured[DELAY-1]);

  a_rec_steady_in_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_engine_row.valid && hold_engine_row.row != '0 |-> $stable(
      hold_engine_rec
  ));

  // masking at the exit
  a_unconfigured_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_engine_row.valid && !hold_engine_rec.configured |-> hold_engine_row.towers == '0);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_failed_lane_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        hold_engine_row.valid && hold_engine_rec.lane_fail[lane]
        |-> hold_engine_row.towers[COLS_PER_LANE*lane+:COLS_PER_LANE] == '0);
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        solver_ctrl_pending,
        solver_ctrl_copy,
        solver_ctrl_epoch,
        solver_ctrl_configured,
        hold_engine_row.valid,
        hold_engine_rec
      }
  ));

endmodule

bind wv_tower_solver wv_tower_solver_checker u_tower_solver_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rx_row_valid          (rx_solver_row.valid),
    .rx_row_index          (rx_solver_row.row),
    .rx_solver_rec_valid   (rx_solver_rec_valid),
    .rx_solver_state       (rx_solver_state),
    .ctrl_solver_commit    (ctrl_solver_commit),
    .commit_copy           (commit_copy),
    .solver_ctrl_pending   (solver_ctrl_pending),
    .solver_ctrl_copy      (solver_ctrl_copy),
    .solver_ctrl_epoch     (solver_ctrl_epoch),
    .solver_ctrl_configured(solver_ctrl_configured),
    .hold_engine_row       (hold_engine_row),
    .hold_engine_rec       (hold_engine_rec)
);
