module wv_bdt_ctrl_checker
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_bdt_pkg::*;
#(
    parameter int unsigned TREE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W-1:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic apb_accepted_s1,
    input logic apb_commit_wait_s1,
    input logic store_ctrl_busy,
    input logic ctrl_store_write,
    input logic ctrl_store_commit,
    input logic apb_counters_clear,
    input rx_events_t rx_ctrl_events,
    input logic framer_ctrl_frame_out,
    input logic framer_ctrl_passes_valid,
    input logic [PASS_INC_W-1:0] framer_ctrl_jet_passes,
    input logic [PASS_INC_W-1:0] framer_ctrl_eg_passes,
    input logic [FRAME_COUNT_W-1:0] counters_apb_frames_in,
    input logic [FRAME_COUNT_W-1:0] counters_apb_frames_out,
    input logic [EVENT_COUNT_W-1:0] counters_apb_crc_err,
    input logic [EVENT_COUNT_W-1:0] counters_apb_framing_err,
    input logic [EVENT_COUNT_W-1:0] counters_apb_strays,
    input logic [EVENT_COUNT_W-1:0] counters_apb_lost,
    input logic [PASS_COUNT_W-1:0] counters_apb_jet_passes,
    input logic [PASS_COUNT_W-1:0] counters_apb_eg_passes
);

  // the pending bound of the model store checker
  localparam int unsigned MAX_WAIT = 2 * TREE_DEPTH + 28;
  localparam int unsigned NUM_COUNTERS = 8;
  localparam int unsigned COUNT_W = 33;

  logic                                        apb_setup;
  logic                                        apb_access;
  int unsigned                                 wait_cycles;

  logic        [NUM_COUNTERS-1:0][COUNT_W-1:0] count_value;
  logic        [NUM_COUNTERS-1:0][COUNT_W-1:0] count_max;
  logic        [NUM_COUNTERS-1:0][COUNT_W-1:0] count_add;
  logic        [NUM_COUNTERS-1:0][COUNT_W-1:0] count_next;

  assign apb_setup  = psel && !penable;
  assign apb_access = psel && penable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles <= 0;
    end else if (!(apb_access && !pready)) begin
      wait_cycles <= 0;
    end else if (wait_cycles < MAX_WAIT) begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  // reset
  // The first edge is left out, because a simulator whose resets act on edges applies a reset
  // that is low from time zero only there.
  a_ready_low_in_reset :
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !pready);

  // apb responses
  a_ready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> apb_access);

  a_error_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_read_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup && !pwrite |=> pready);

  a_write_no_wait_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_setup && pwrite && !store_ctrl_busy |=> pready);

  a_wait_only_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_accepted_s1 && apb_access && !pready |-> apb_commit_wait_s1 && store_ctrl_busy);

  a_held_write_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_accepted_s1 && apb_access && apb_commit_wait_s1 && !store_ctrl_busy |-> pready);

  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < MAX_WAIT);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && pslverr && !pwrite |-> prdata == '0);

  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pready && pwrite |-> prdata == '0);

  // model store requests
  a_store_write_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_store_write |-> apb_access && pready && pwrite && !pslverr && !store_ctrl_busy);

  a_commit_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_store_commit |-> apb_access && pready && pwrite && !pslverr && !store_ctrl_busy &&
      paddr == ADDR_CTRL && pwdata[CTRL_COMMIT_BIT]);

  a_commit_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && pready && pwrite && paddr == ADDR_CTRL && pwdata[CTRL_COMMIT_BIT]
      |-> ctrl_store_commit);

  a_clear_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_counters_clear == (apb_access && pready && pwrite && paddr == ADDR_CTRL &&
      pwdata[CTRL_COUNT_CLEAR_BIT]));

  // counters, in register order, saturating, and counted after a clear of the same cycle
  assign count_value = {
    COUNT_W'(counters_apb_eg_passes),
    COUNT_W'(counters_apb_jet_passes),
    COUNT_W'(counters_apb_lost),
    COUNT_W'(counters_apb_strays),
    COUNT_W'(counters_apb_framing_err),
    COUNT_W'(counters_apb_crc_err),
    COUNT_W'(counters_apb_frames_out),
    COUNT_W'(counters_apb_frames_in)
  };

  assign count_max = {
    COUNT_W'({PASS_COUNT_W{1'b1}}),
    COUNT_W'({PASS_COUNT_W{1'b1}}),
    COUNT_W'({EVENT_COUNT_W{1'b1}}),
    COUNT_W'({EVENT_COUNT_W{1'b1}}),
    COUNT_W'({EVENT_COUNT_W{1'b1}}),
    COUNT_W'({EVENT_COUNT_W{1'b1}}),
    COUNT_W'({FRAME_COUNT_W{1'b1}}),
    COUNT_W'({FRAME_COUNT_W{1'b1}})
  };

  assign count_add = {
    COUNT_W'(framer_ctrl_passes_valid ? framer_ctrl_eg_passes : '0),
    COUNT_W'(framer_ctrl_passes_valid ? framer_ctrl_jet_passes : '0),
    COUNT_W'(rx_ctrl_events.lost),
    COUNT_W'(rx_ctrl_events.stray),
    COUNT_W'(rx_ctrl_events.framing_error),
    COUNT_W'(rx_ctrl_events.crc_error),
    COUNT_W'(framer_ctrl_frame_out),
    COUNT_W'(rx_ctrl_events.frame_in)
  };

  for (genvar counter = 0; counter < NUM_COUNTERS; counter++) begin : g_counter
    logic [COUNT_W-1:0] count_sum;

    assign count_sum = count_value[counter] + count_add[counter];
    assign count_next[counter] = apb_counters_clear ? count_add[counter] :
        count_sum > count_max[counter] ? count_max[counter] : count_sum;

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count_value[counter] == $past(
        count_next[counter]
    ));
  end

endmodule

bind wv_bdt_ctrl wv_bdt_ctrl_checker #(
    .TREE_DEPTH(TREE_DEPTH)
) u_ctrl_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .psel                    (psel),
    .penable                 (penable),
    .pwrite                  (pwrite),
    .paddr                   (paddr),
    .pwdata                  (pwdata),
    .prdata                  (prdata),
    .pready                  (pready),
    .pslverr                 (pslverr),
    .apb_accepted_s1         (apb_accepted_s1),
    .apb_commit_wait_s1      (apb_commit_wait_s1),
    .store_ctrl_busy         (store_ctrl_busy),
    .ctrl_store_write        (ctrl_store_write),
    .ctrl_store_commit       (ctrl_store_commit),
    .apb_counters_clear      (apb_counters_clear),
    .rx_ctrl_events          (rx_ctrl_events),
    .framer_ctrl_frame_out   (framer_ctrl_frame_out),
    .framer_ctrl_passes_valid(framer_ctrl_passes_valid),
    .framer_ctrl_jet_passes  (framer_ctrl_jet_passes),
    .framer_ctrl_eg_passes   (framer_ctrl_eg_passes),
    .counters_apb_frames_in  (counters_apb_frames_in),
    .counters_apb_frames_out (counters_apb_frames_out),
    .counters_apb_crc_err    (counters_apb_crc_err),
    .counters_apb_framing_err(counters_apb_framing_err),
    .counters_apb_strays     (counters_apb_strays),
    .counters_apb_lost       (counters_apb_lost),
    .counters_apb_jet_passes (counters_apb_jet_passes),
    .counters_apb_eg_passes  (counters_apb_eg_passes)
);
