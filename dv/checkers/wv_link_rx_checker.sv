module wv_link_rx_checker
  import wv_pkg::*;
#(
    parameter  int unsigned DEPTH  = 9,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input raw_row_t                                rx_solver_row,
    input logic                                    rx_solver_rec_valid,
    input tick_rec_t                               rx_solver_rec,
    input align_state_e                            rx_ctrl_state,
    input logic         [NUM_LANES-1:0]            rx_ctrl_in_sync,
    input lane_events_t [NUM_LANES-1:0]            rx_ctrl_lane_events,
    input logic                                    rx_ctrl_adopt,
    input logic                                    rx_ctrl_stretch,
    input logic                                    align_lane_read_s2,
    input logic         [    ROW_W-1:0]            align_lane_row_s2,
    input logic         [NUM_LANES-1:0]            align_lane_join_s2,
    input logic         [NUM_LANES-1:0]            lane_align_word_bad_s2,
    input logic         [NUM_LANES-1:0]            lane_align_lap_fail_s2,
    input logic         [NUM_LANES-1:0]            lane_align_zero_s1,
    input logic         [NUM_LANES-1:0]            lane_fifo_push_s1,
    input logic         [NUM_LANES-1:0][PTR_W-1:0] lane_fifo_waddr_s1,
    input logic         [NUM_LANES-1:0][PTR_W-1:0] lane_fifo_raddr_s2
);

  localparam int unsigned SEQ_W = 32;
  localparam int unsigned GAP_W = 6;
  localparam int unsigned TICK_CYCLES = NUM_ROWS;
  localparam int unsigned MAX_GAP = NUM_ROWS - 1;
  localparam int unsigned MIN_SKIP_SPACING = 2 * NUM_ROWS - (DEPTH - 1);
  localparam logic [ROW_W-1:0] LAST_ROW = '1;

  // every written word gets a sequence number, kept beside the fifo entry it went to
  logic [SEQ_W-1:0] write_count[NUM_LANES];
  logic [SEQ_W-1:0] stamp[NUM_LANES][DEPTH];
  logic [SEQ_W-1:0] zero_stamp[NUM_LANES];
  logic [SEQ_W-1:0] last_stamp[NUM_LANES];
  logic [SEQ_W-1:0] read_stamp[NUM_LANES];
  logic [SEQ_W-1:0] expected_stamp[NUM_LANES];
  logic [NUM_LANES-1:0] follows;
  int outstanding[NUM_LANES];
  logic [NUM_LANES-1:0] chain_ok;
  logic [NUM_LANES-1:0] tick_ok;
  logic [NUM_LANES-1:0] stays_read;
  logic [NUM_LANES-1:0] row0_read;
  logic [NUM_LANES-1:0] row0_pass;
  logic [NUM_LANES-1:0] row0_follows;
  logic [NUM_LANES-1:0] row0_chain;
  int row0_outstanding[NUM_LANES];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign read_stamp[lane] = stamp[lane][lane_fifo_raddr_s2[lane][ADDR_W-1:0]];
    assign expected_stamp[lane] = align_lane_join_s2[lane] ? zero_stamp[lane]
                                                           : last_stamp[lane] + 1'b1;
    assign follows[lane] = read_stamp[lane] == expected_stamp[lane];
    assign outstanding[lane] = int'(write_count[lane] - expected_stamp[lane]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_count[lane] <= '0;
        zero_stamp[lane]  <= '0;
        for (int entry = 0; entry < DEPTH; entry++) begin
          stamp[lane][entry] <= '1;
        end
      end else if (lane_fifo_push_s1[lane]) begin
        stamp[lane][lane_fifo_waddr_s1[lane][ADDR_W-1:0]] <= write_count[lane];
        write_count[lane] <= write_count[lane] + 1'b1;
        if (lane_align_zero_s1[lane]) begin
          zero_stamp[lane] <= write_count[lane];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_stamp[lane] <= '0;
        chain_ok[lane]   <= 1'b0;
        tick_ok[lane]    <= 1'b0;
      end else if (align_lane_read_s2) begin
        last_stamp[lane] <= read_stamp[lane];
        chain_ok[lane] <= (align_lane_join_s2[lane] || chain_ok[lane]) && follows[lane] &&
            !lane_align_word_bad_s2[lane];
        tick_ok[lane] <= ((align_lane_row_s2 == '0) || tick_ok[lane]) && follows[lane] &&
            (align_lane_join_s2[lane] || rx_ctrl_in_sync[lane]);
      end
    end

    // A lane in sync that does not join at row 0 may leave sync there at a skip, which the
    // in-sync mask shows a cycle later, so its row 0 read is judged in the next cycle.
    assign stays_read[lane] = align_lane_join_s2[lane] ||
        (rx_ctrl_in_sync[lane] && (align_lane_row_s2 != '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row0_read[lane] <= 1'b0;
      end else begin
        row0_read[lane] <= align_lane_read_s2 && (align_lane_row_s2 == '0) &&
            !align_lane_join_s2[lane] && rx_ctrl_in_sync[lane];
      end
    end

    always_ff @(posedge clk) begin
      row0_pass[lane] <= !lane_align_word_bad_s2[lane];
      row0_follows[lane] <= follows[lane];
      row0_chain[lane] <= chain_ok[lane];
      row0_outstanding[lane] <= outstanding[lane];
    end

    // a word that passes the read-side checks is the next word the lane wrote
    a_no_stale_read_passes :
    assert property (@(posedge clk) disable iff (!rst_n)
        align_lane_read_s2 && stays_read[lane] && !lane_align_word_bad_s2[lane] |-> follows[lane]);

    a_no_stale_read_passes_row0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        row0_read[lane] && rx_ctrl_in_sync[lane] && row0_pass[lane] |-> row0_follows[lane]);

    // a lane in sync never has more words outstanding than the fifo holds
    a_fifo_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        align_lane_read_s2 && stays_read[lane] && (align_lane_join_s2[lane] || chain_ok[lane])
        |-> outstanding[lane] <= int'(DEPTH));

    a_fifo_no_overflow_row0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        row0_read[lane] && rx_ctrl_in_sync[lane] && row0_chain[lane]
        |-> row0_outstanding[lane] <= int'(DEPTH));

    // a lane passes a tick only when its 16 words were written one after another
    a_passing_lane_read_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_solver_rec_valid && !rx_solver_rec.lane_fail[lane] |-> tick_ok[lane]);

    // counter events only for lanes in sync, and a slip takes the lane out
    a_events_in_sync :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_solver_rec_valid && rx_solver_rec.out_of_sync[lane] |->
        !rx_ctrl_lane_events[lane].crc && !rx_ctrl_lane_events[lane].framing &&
        !rx_ctrl_lane_events[lane].slip);

    a_slip_leaves_sync :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_solver_rec_valid && rx_ctrl_lane_events[lane].slip |-> !rx_ctrl_in_sync[lane]);

    // a crc failure of a frame read in place never slips, and a refused lane is out of sync
    a_crc_failure_keeps_sync :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_ctrl_lane_events[lane].crc |-> !rx_ctrl_lane_events[lane].slip &&
        !rx_ctrl_lane_events[lane].framing);

    a_refused_out_of_sync :
    assert property (@(posedge clk) disable iff (!rst_n)
        rx_ctrl_lane_events[lane].skew |-> !rx_ctrl_in_sync[lane] &&
        rx_solver_rec.out_of_sync[lane]);

    // a lap error in any read of a lane in sync is a slip
    a_lap_error_slips :
    assert property (@(posedge clk) disable iff (!rst_n)
        align_lane_read_s2 && (align_lane_row_s2 == LAST_ROW) && rx_ctrl_in_sync[lane] &&
        lane_align_lap_fail_s2[lane] |=> rx_ctrl_lane_events[lane].slip);
  end

  // one verdict per tick, with row 15
  a_one_verdict_per_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_rec_valid == (rx_solver_row.valid && (rx_solver_row.row == LAST_ROW)));

  a_events_with_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rx_solver_rec_valid |-> (rx_ctrl_lane_events == '0) && !rx_ctrl_adopt && !rx_ctrl_stretch);

  a_adopt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_ctrl_adopt == (rx_solver_rec_valid && rx_solver_rec.adopted));

  a_out_of_sync_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_rec_valid |-> (rx_solver_rec.out_of_sync & ~rx_solver_rec.lane_fail) == '0);

  // a frame every tick once running
  a_rows_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_row.valid && (rx_solver_row.row != LAST_ROW) |=>
      rx_solver_row.valid && (rx_solver_row.row == $past(
      rx_solver_row.row
  ) + 1'b1));

  a_tick_follows_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_row.valid && (rx_solver_row.row == LAST_ROW) && (rx_ctrl_state == ALIGN_RUN) |->
      ##[1:MAX_GAP+1] (rx_solver_row.valid || (rx_ctrl_state != ALIGN_RUN)));

  a_joins_at_row_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (align_lane_join_s2 != '0) |-> align_lane_read_s2 && (align_lane_row_s2 == '0));

  a_in_sync_changes_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_ctrl_in_sync != $past(
      rx_ctrl_in_sync
  )) |-> $past(
      align_lane_read_s2 && ((align_lane_row_s2 == '0) || (align_lane_row_s2 == LAST_ROW))
  ) || (rx_ctrl_state != ALIGN_RUN));

  // the read point moves only by an announced stretch or skip
  logic [GAP_W-1:0] since_row0;
  logic             row0_seen;
  logic             stretch_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_row0   <= '0;
      row0_seen    <= 1'b0;
      stretch_seen <= 1'b0;
    end else if (rx_ctrl_state != ALIGN_RUN) begin
      row0_seen    <= 1'b0;
      stretch_seen <= 1'b0;
    end else begin
      if (rx_solver_row.valid && (rx_solver_row.row == '0)) begin
        since_row0   <= GAP_W'(1);
        row0_seen    <= 1'b1;
        stretch_seen <= 1'b0;
      end else begin
        since_row0 <= (since_row0 == '1) ? since_row0 : since_row0 + 1'b1;
        if (rx_ctrl_stretch) begin
          stretch_seen <= 1'b1;
        end
      end
    end
  end

  a_read_point_moves_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_row.valid && (rx_solver_row.row == '0) && row0_seen && (rx_ctrl_state == ALIGN_RUN)
      |-> (since_row0 >= GAP_W'(TICK_CYCLES)) &&
      (since_row0 <= GAP_W'(TICK_CYCLES + MAX_GAP)) &&
      ((since_row0 != GAP_W'(TICK_CYCLES)) == stretch_seen));

  // a skip moves the read point earlier by 1 to 8 cycles and leaves out one tick
  logic [GAP_W-1:0] last_spacing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_spacing <= '0;
    end else if (rx_solver_row.valid && (rx_solver_row.row == '0)) begin
      last_spacing <= row0_seen ? since_row0 : '0;
    end
  end

  a_skip_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_rec_valid && rx_solver_rec.moved |->
      (last_spacing >= GAP_W'(MIN_SKIP_SPACING)) && !rx_solver_rec.stretched);

  // the tick number counts on unless adopted
  logic [TICK_W-1:0] last_tick;
  logic              last_tick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tick_valid <= 1'b0;
      last_tick       <= '0;
    end else if (rx_solver_rec_valid) begin
      last_tick_valid <= rx_ctrl_state == ALIGN_RUN;
      last_tick       <= rx_solver_rec.tick;
    end else if (rx_ctrl_state != ALIGN_RUN) begin
      last_tick_valid <= 1'b0;
    end
  end

  a_tick_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_solver_rec_valid && last_tick_valid && !rx_solver_rec.adopted |->
      rx_solver_rec.tick == last_tick + (rx_solver_rec.moved ? 2'd2 : 2'd1));

endmodule

bind wv_link_rx wv_link_rx_checker #(.DEPTH(DEPTH)) u_link_rx_checker (.*);
