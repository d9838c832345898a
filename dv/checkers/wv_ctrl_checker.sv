module wv_ctrl_checker
  import wv_pkg::*;
#(
    parameter int unsigned MAX_WAIT = 64
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             psel,
    input logic                                             penable,
    input logic                                             pwrite,
    input logic [    APB_DATA_W-1:0]                        prdata,
    input logic                                             pready,
    input logic                                             pslverr,
    input logic                                             apb_accepted_s1,
    input logic                                             solver_ctrl_pending,
    input logic                                             solver_ctrl_copy,
    input logic                                             ctrl_solver_commit,
    input logic                                             ctrl_solver_stage_write,
    input logic                                             ctrl_spy_read,
    input logic                                             spy_ctrl_busy,
    input logic                                             apb_commit_request,
    input logic                                             apb_counters_clear,
    input logic [     NUM_LANES-1:0][3:0][LANE_COUNT_W-1:0] counters_apb_lane,
    input logic [ FRAME_COUNT_W-1:0]                        counters_apb_frames_sent,
    input logic [GLOBAL_COUNT_W-1:0]                        counters_apb_adoptions,
    input logic [GLOBAL_COUNT_W-1:0]                        counters_apb_stretches
);

  logic apb_setup;
  logic apb_wait;
  logic [$clog2(MAX_WAIT+1)-1:0] apb_wait_cycles;

  assign apb_setup = psel && !penable;
  assign apb_wait  = psel && penable && !pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_wait_cycles <= '0;
    end else if (!apb_wait) begin
      apb_wait_cycles <= '0;
    end else if (apb_wait_cycles != MAX_WAIT) begin
      apb_wait_cycles <= apb_wait_cycles + 1'b1;
    end
  end

  // reset
  // The first sampled edge is skipped, because a model with edge-triggered resets applies a
  // reset that is low from time zero only at that edge.
  a_ready_low_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !pready);

  // apb responses
  a_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_error_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_read_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup && !pwrite |=> pready);

  a_write_waits_only_for_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_setup && pwrite && !solver_ctrl_pending && !ctrl_solver_commit |=> pready);

  a_wait_only_before_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_accepted_s1 && psel && penable && !pready |-> solver_ctrl_pending && !solver_ctrl_copy);

  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) apb_wait_cycles != MAX_WAIT);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && pslverr && !pwrite |-> prdata == '0);

  // commit and staging
  a_commit_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_solver_commit |-> !solver_ctrl_pending);

  a_stage_write_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_solver_stage_write |-> psel && penable && pready && pwrite && !pslverr);

  a_stage_write_pending_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_solver_stage_write && solver_ctrl_pending |-> solver_ctrl_copy);

  a_commit_request_pending_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_commit_request && solver_ctrl_pending |-> solver_ctrl_copy);

  // spy
  a_spy_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_spy_read |-> !spy_ctrl_busy);

  // counters saturate and step by one
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    for (genvar kind = 0; kind < 4; kind++) begin : g_kind
      a_lane_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          !apb_counters_clear && &counters_apb_lane[lane][kind]
          |=> &counters_apb_lane[lane][kind]);

      a_lane_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          !apb_counters_clear |=> counters_apb_lane[lane][kind] - $past(
          counters_apb_lane[lane][kind]
      ) <= 1);

      a_lane_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          apb_counters_clear |=> counters_apb_lane[lane][kind] <= 1);
    end
  end

  a_frames_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !apb_counters_clear && &counters_apb_frames_sent |=> &counters_apb_frames_sent);

  a_frames_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !apb_counters_clear |=> counters_apb_frames_sent - $past(
      counters_apb_frames_sent
  ) <= 1);

  a_adoptions_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !apb_counters_clear && &counters_apb_adoptions |=> &counters_apb_adoptions);

  a_adoptions_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !apb_counters_clear |=> counters_apb_adoptions - $past(
      counters_apb_adoptions
  ) <= 1);

  a_stretches_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !apb_counters_clear && &counters_apb_stretches |=> &counters_apb_stretches);

  a_stretches_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !apb_counters_clear |=> counters_apb_stretches - $past(
      counters_apb_stretches
  ) <= 1);

  a_global_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_counters_clear |=> counters_apb_frames_sent <= 1 && counters_apb_adoptions <= 1 &&
      counters_apb_stretches <= 1);

endmodule

bind wv_ctrl wv_ctrl_checker u_ctrl_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .psel                    (psel),
    .penable                 (penable),
    .pwrite                  (pwrite),
    .prdata                  (prdata),
    .pready                  (pready),
    .pslverr                 (pslverr),
    .apb_accepted_s1         (apb_accepted_s1),
    .solver_ctrl_pending     (solver_ctrl_pending),
    .solver_ctrl_copy        (solver_ctrl_copy),
    .ctrl_solver_commit      (ctrl_solver_commit),
    .ctrl_solver_stage_write (ctrl_solver_stage_write),
    .ctrl_spy_read           (ctrl_spy_read),
    .spy_ctrl_busy           (spy_ctrl_busy),
    .apb_commit_request      (apb_commit_request),
    .apb_counters_clear      (apb_counters_clear),
    .counters_apb_lane       (counters_apb_lane),
    .counters_apb_frames_sent(counters_apb_frames_sent),
    .counters_apb_adoptions  (counters_apb_adoptions),
    .counters_apb_stretches  (counters_apb_stretches)
);
