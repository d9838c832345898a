module wv_deskew_fifo
  import wv_pkg::*;
#(
    parameter  int unsigned DEPTH  = 9,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = ADDR_W + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   lane_fifo_push_s1,
    input  lane_word_t             lane_fifo_word_s1,
    input  logic                   lane_fifo_crc_ok_s1,
    output logic       [PTR_W-1:0] fifo_lane_wptr_s1,
    input  logic                   lane_fifo_pop_s2,
    input  logic                   lane_fifo_load_s2,
    input  logic       [PTR_W-1:0] lane_fifo_load_ptr_s2,
    output logic       [PTR_W-1:0] fifo_lane_rptr_s2,
    output lane_word_t             fifo_lane_word_s2,
    output logic                   fifo_lane_crc_ok_s2,
    output logic                   fifo_lane_lap_ok_s2,
    output logic       [PTR_W-1:0] fifo_lane_fill_s2
);

  typedef struct packed {
    logic       crc_ok;
    lane_word_t word;
  } entry_t;

  // a pointer is {lap, address}, the address counts 0 to DEPTH-1
  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    if (ptr[ADDR_W-1:0] == ADDR_W'(DEPTH - 1)) begin
      return {~ptr[PTR_W-1], ADDR_W'(0)};
    end
    return {ptr[PTR_W-1], ptr[ADDR_W-1:0] + ADDR_W'(1)};
  endfunction

  entry_t [DEPTH-1:0] entries_s1;
  logic   [DEPTH-1:0] laps_s1;
  logic   [PTR_W-1:0] wptr_s1;
  logic   [PTR_W-1:0] rptr_s2;
  logic   [PTR_W-1:0] read_ptr_s2;
  entry_t             read_entry_s2;
  logic               read_lap_s2;
  logic   [PTR_W-1:0] wptr_next_s1;
  logic   [PTR_W-1:0] rptr_next_s2;

  // write side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wptr_s1 <= '0;
    end else if (lane_fifo_push_s1) begin
      wptr_s1 <= wptr_next_s1;
    end
  end

  // Lap tags reset to the lap before the first one, so an entry never written fails its
  // first read.
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        laps_s1[entry] <= 1'b1;
      end else if (lane_fifo_push_s1 && (wptr_s1[ADDR_W-1:0] == ADDR_W'(entry))) begin
        laps_s1[entry] <= wptr_s1[PTR_W-1];
      end
    end

    always_ff @(posedge clk) begin
      if (lane_fifo_push_s1 && (wptr_s1[ADDR_W-1:0] == ADDR_W'(entry))) begin
        entries_s1[entry] <= '{crc_ok: lane_fifo_crc_ok_s1, word: lane_fifo_word_s1};
      end
    end
  end

  assign fifo_lane_wptr_s1 = wptr_s1;

  // read side
  assign read_ptr_s2 = lane_fifo_load_s2 ? lane_fifo_load_ptr_s2 : rptr_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rptr_s2 <= '0;
    end else if (lane_fifo_pop_s2) begin
      rptr_s2 <= rptr_next_s2;
    end
  end

  always_comb begin
    read_entry_s2 = '0;
    read_lap_s2   = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (read_ptr_s2[ADDR_W-1:0] == ADDR_W'(entry)) begin
        read_entry_s2 = entries_s1[entry];
        read_lap_s2   = laps_s1[entry];
      end
    end
  end

  assign fifo_lane_rptr_s2   = read_ptr_s2;
  assign fifo_lane_word_s2   = read_entry_s2.word;
  assign fifo_lane_crc_ok_s2 = read_entry_s2.crc_ok;
  assign fifo_lane_lap_ok_s2 = read_lap_s2 == read_ptr_s2[PTR_W-1];

  // words written and not yet read, modulo two laps, kept in a register for the aligner
  function automatic logic [PTR_W-1:0] fill_of(input logic [PTR_W-1:0] write_ptr,
                                               input logic [PTR_W-1:0] read_ptr);
    logic [ADDR_W:0] addr_diff;
    addr_diff = {1'b0, write_ptr[ADDR_W-1:0]} - {1'b0, read_ptr[ADDR_W-1:0]};
    if (write_ptr[PTR_W-1] != read_ptr[PTR_W-1]) begin
      return addr_diff + PTR_W'(DEPTH);
    end
    if (addr_diff[ADDR_W]) begin
      return addr_diff + PTR_W'(2 * DEPTH);
    end
    return addr_diff;
  endfunction

  assign wptr_next_s1 = lane_fifo_push_s1 ? ptr_next(wptr_s1) : wptr_s1;
  assign rptr_next_s2 = lane_fifo_pop_s2 ? ptr_next(read_ptr_s2) : rptr_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_lane_fill_s2 <= '0;
    end else begin
      fifo_lane_fill_s2 <= fill_of(wptr_next_s1, rptr_next_s2);
    end
  end

endmodule
