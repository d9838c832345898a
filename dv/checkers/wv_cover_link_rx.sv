module wv_cover_link_rx
  import wv_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic         [NUM_LANES-1:0] ctrl_rx_lane_en,
    input logic                         ctrl_rx_realign,
    input logic                         rx_solver_rec_valid,
    input tick_rec_t                    rx_solver_rec,
    input align_state_e                 rx_ctrl_state,
    input logic         [NUM_LANES-1:0] rx_ctrl_in_sync,
    input lane_events_t [NUM_LANES-1:0] rx_ctrl_lane_events
);

  logic [NUM_LANES-1:0] in_sync_q;
  logic [NUM_LANES-1:0] slipped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sync_q <= '0;
      slipped   <= '0;
    end else begin
      in_sync_q <= rx_ctrl_in_sync;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (rx_ctrl_lane_events[lane].slip) slipped[lane] <= 1'b1;
        else if (rx_ctrl_in_sync[lane] && !in_sync_q[lane]) slipped[lane] <= 1'b0;
      end
    end
  end

  // each lane with each error kind, and its return to sync
  covergroup cg_rx_lane_event with function sample (int unsigned lane, int unsigned kind);
    cp_lane: coverpoint lane {bins lane[] = {[0 : NUM_LANES - 1]};}
    cp_kind: coverpoint kind {
      bins crc = {0}; bins framing = {1}; bins slip = {2}; bins skew = {3}; bins rejoin = {4};
    }
    x_lane_kind: cross cp_lane, cp_kind;
  endgroup

  cg_rx_lane_event lane_event_cover = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (rx_ctrl_lane_events[lane].crc) lane_event_cover.sample(lane, 0);
        if (rx_ctrl_lane_events[lane].framing) lane_event_cover.sample(lane, 1);
        if (rx_ctrl_lane_events[lane].slip) lane_event_cover.sample(lane, 2);
        if (rx_ctrl_lane_events[lane].skew) lane_event_cover.sample(lane, 3);
        if (rx_ctrl_in_sync[lane] && !in_sync_q[lane] && slipped[lane]) begin
          lane_event_cover.sample(lane, 4);
        end
      end
    end
  end

  // tick records
  c_tick_adopted :
  cover property (@(posedge clk) disable iff (!rst_n) rx_solver_rec_valid && rx_solver_rec.adopted);

  c_read_point_stretched :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_solver_rec_valid && rx_solver_rec.stretched);

  c_every_lane_failing :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_solver_rec_valid && &rx_solver_rec.lane_fail);

  c_lane_out_of_sync_in_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_solver_rec_valid && |rx_solver_rec.out_of_sync);

  // states, realign and lane enables
  c_collect_to_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_state == ALIGN_COLLECT ##1 rx_ctrl_state == ALIGN_RUN);

  c_realign_in_run :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_rx_realign && rx_ctrl_state == ALIGN_RUN);

  c_realign_in_collect :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_rx_realign && rx_ctrl_state == ALIGN_COLLECT);

  c_run_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_state == ALIGN_RUN ##1 rx_ctrl_state == ALIGN_IDLE);

  c_lane_disabled_in_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_state == ALIGN_RUN && ctrl_rx_lane_en != '1);

  c_all_lanes_out_of_sync_in_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_state == ALIGN_RUN && rx_ctrl_in_sync == '0);

endmodule

bind wv_link_rx wv_cover_link_rx u_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_rx_lane_en    (ctrl_rx_lane_en),
    .ctrl_rx_realign    (ctrl_rx_realign),
    .rx_solver_rec_valid(rx_solver_rec_valid),
    .rx_solver_rec      (rx_solver_rec),
    .rx_ctrl_state      (rx_ctrl_state),
    .rx_ctrl_in_sync    (rx_ctrl_in_sync),
    .rx_ctrl_lane_events(rx_ctrl_lane_events)
);
