module wv_cover_ctrl
  import wv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic pslverr,
    input logic apb_spy_s0,
    input logic apb_error_s0,
    input logic apb_commit_request,
    input logic apb_counters_clear,
    input logic commit_defer_s1,
    input logic ctrl_rx_realign,
    input logic ctrl_solver_stage_write,
    input logic solver_ctrl_pending,
    input logic spy_ctrl_busy,
    input logic spy_ctrl_done,
    input logic ctrl_spy_arm,
    input logic ctrl_spy_read,
    input logic [SPY_SRC_W-1:0] ctrl_spy_source,
    input logic [2:0] ctrl_spy_frames
);

  logic apb_setup;

  assign apb_setup = psel && !penable;

  // commit while pending, and staging writes held by it
  c_commit_request_while_pending :
  cover property (@(posedge clk) disable iff (!rst_n) apb_commit_request && solver_ctrl_pending);

  c_commit_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) commit_defer_s1);

  c_transfer_held :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready);

  c_stage_write_while_pending :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_solver_stage_write && solver_ctrl_pending);

  // errors and the spy window
  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);

  c_read_during_capture :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_setup && !pwrite && apb_spy_s0 && spy_ctrl_busy && apb_error_s0);

  c_write_to_spy_window :
  cover property (@(posedge clk) disable iff (!rst_n) apb_setup && pwrite && apb_spy_s0);

  // every spy source, counted when its capture completes
  // These are written out one by one, because Verilator writes no valid count for a
  // covergroup whose sampling it folds away, as it does in the build without the spy buffer.
  logic spy_done_q;
  logic spy_done_rise;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) spy_done_q <= 1'b0;
    else spy_done_q <= spy_ctrl_done;
  end

  assign spy_done_rise = spy_ctrl_done && !spy_done_q;

  c_spy_source_lane0 :
  cover property (@(posedge clk) disable iff (!rst_n) spy_done_rise && ctrl_spy_source == 4'd0);

  c_spy_source_lane1 :
  cover property (@(posedge clk) disable iff (!rst_n) spy_done_rise && ctrl_spy_source == 4'd1);

  c_spy_source_lane2 :
  cover property (@(posedge clk) disable iff (!rst_n) spy_done_rise && ctrl_spy_source == 4'd2);

  c_spy_source_lane3 :
  cover property (@(posedge clk) disable iff (!rst_n) spy_done_rise && ctrl_spy_source == 4'd3);

  c_spy_source_lane4 :
  cover property (@(posedge clk) disable iff (!rst_n) spy_done_rise && ctrl_spy_source == 4'd4);

  c_spy_source_lane5 :
  cover property (@(posedge clk) disable iff (!rst_n) spy_done_rise && ctrl_spy_source == 4'd5);

  c_spy_source_lane6 :
  cover property (@(posedge clk) disable iff (!rst_n) spy_done_rise && ctrl_spy_source == 4'd6);

  c_spy_source_lane7 :
  cover property (@(posedge clk) disable iff (!rst_n) spy_done_rise && ctrl_spy_source == 4'd7);

  c_spy_source_tx :
  cover property (@(posedge clk) disable iff (!rst_n) spy_done_rise && ctrl_spy_source == SPY_SRC_TX);

  c_spy_longest_capture :
  cover property (@(posedge clk) disable iff (!rst_n) spy_done_rise && &ctrl_spy_frames);

  c_spy_rearm_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_spy_arm && spy_ctrl_busy);

  c_spy_read_after_capture :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_spy_read && spy_ctrl_done);

  // control strobes
  c_realign :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_rx_realign);

  c_counters_clear :
  cover property (@(posedge clk) disable iff (!rst_n) apb_counters_clear);

endmodule

bind wv_ctrl wv_cover_ctrl u_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .psel                   (psel),
    .penable                (penable),
    .pwrite                 (pwrite),
    .pready                 (pready),
    .pslverr                (pslverr),
    .apb_spy_s0             (apb_spy_s0),
    .apb_error_s0           (apb_error_s0),
    .apb_commit_request     (apb_commit_request),
    .apb_counters_clear     (apb_counters_clear),
    .commit_defer_s1        (commit_defer_s1),
    .ctrl_rx_realign        (ctrl_rx_realign),
    .ctrl_solver_stage_write(ctrl_solver_stage_write),
    .solver_ctrl_pending    (solver_ctrl_pending),
    .spy_ctrl_busy          (spy_ctrl_busy),
    .spy_ctrl_done          (spy_ctrl_done),
    .ctrl_spy_arm           (ctrl_spy_arm),
    .ctrl_spy_read          (ctrl_spy_read),
    .ctrl_spy_source        (ctrl_spy_source),
    .ctrl_spy_frames        (ctrl_spy_frames)
);
