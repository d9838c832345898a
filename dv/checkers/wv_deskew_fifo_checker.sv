module wv_deskew_fifo_checker
  import wv_pkg::*;
#(
    parameter  int unsigned DEPTH    = 9,
    parameter  int unsigned MAX_IDLE = DEPTH,
    localparam int unsigned ADDR_W   = $clog2(DEPTH),
    localparam int unsigned PTR_W    = ADDR_W + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   lane_fifo_push_s1,
    input lane_word_t             lane_fifo_word_s1,
    input logic                   lane_fifo_crc_ok_s1,
    input logic       [PTR_W-1:0] fifo_lane_wptr_s1,
    input logic                   lane_fifo_pop_s2,
    input logic                   lane_fifo_load_s2,
    input logic       [PTR_W-1:0] lane_fifo_load_ptr_s2,
    input lane_word_t             fifo_lane_word_s2,
    input logic                   fifo_lane_crc_ok_s2,
    input logic                   fifo_lane_lap_ok_s2
);

  localparam int unsigned SEQ_W = 32;
  localparam int unsigned POSITIONS = 2 * DEPTH;
  localparam int unsigned HISTORY = 4 * DEPTH;

  typedef struct packed {
    logic       crc_ok;
    lane_word_t word;
  } entry_t;

  // every push gets a sequence number, and the last push at each pointer value is kept
  logic        [SEQ_W-1:0] write_count;
  logic        [SEQ_W-1:0] position_seq   [POSITIONS];
  logic                    position_valid [POSITIONS];
  entry_t                  pushed         [  HISTORY];

  logic                    tracking;
  logic        [SEQ_W-1:0] expect_seq;
  int unsigned             idle;

  logic                    source_tracked;
  logic        [SEQ_W-1:0] source_seq;
  logic        [SEQ_W-1:0] source_age;
  logic                    source_held;
  logic                    good_read;
  logic                    read_matches;
  entry_t                  read_entry;
  logic                    load_written;
  logic        [SEQ_W-1:0] load_age;

  function automatic int unsigned position(input logic [PTR_W-1:0] ptr);
    return int'(ptr[PTR_W-1]) * DEPTH + int'(ptr[ADDR_W-1:0]);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count <= '0;
      for (int p = 0; p < POSITIONS; p++) begin
        position_valid[p] <= 1'b0;
      end
    end else if (lane_fifo_push_s1) begin
      write_count <= write_count + 1'b1;
      position_seq[position(fifo_lane_wptr_s1)] <= write_count;
      position_valid[position(fifo_lane_wptr_s1)] <= 1'b1;
      pushed[write_count%HISTORY] <= '{crc_ok: lane_fifo_crc_ok_s1, word: lane_fifo_word_s1};
    end
  end

  assign read_entry = '{crc_ok: fifo_lane_crc_ok_s2, word: fifo_lane_word_s2};

  // A chain starts at a load and follows the reads while they pass the lap check. The aligner
  // loads only a word pushed at most two laps ago and reads a lane in sync at least every
  // MAX_IDLE + 1 cycles, so a chain outside those bounds is dropped.
  always_comb begin
    load_written = position_valid[position(lane_fifo_load_ptr_s2)];
    load_age = write_count - position_seq[position(lane_fifo_load_ptr_s2)];
    if (lane_fifo_load_s2) begin
      source_seq = position_seq[position(lane_fifo_load_ptr_s2)];
      source_tracked = load_written && (load_age <= SEQ_W'(POSITIONS));
    end else begin
      source_seq = expect_seq;
      source_tracked = tracking;
    end
    source_age = write_count - source_seq;
    source_held = (source_age >= SEQ_W'(1)) && (source_age <= SEQ_W'(DEPTH));
    good_read = lane_fifo_pop_s2 && source_tracked && fifo_lane_lap_ok_s2;
    read_matches = source_held && (pushed[source_seq%HISTORY] == read_entry);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking   <= 1'b0;
      expect_seq <= '0;
      idle       <= 0;
    end else if (lane_fifo_pop_s2) begin
      tracking   <= source_tracked && fifo_lane_lap_ok_s2;
      expect_seq <= source_seq + 1'b1;
      idle       <= 0;
    end else if (idle == MAX_IDLE) begin
      tracking <= 1'b0;
    end else begin
      idle <= idle + 1;
    end
  end

  a_good_read_is_next_word :
  assert property (@(posedge clk) disable iff (!rst_n) good_read |-> read_matches)
  else $error("deskew fifo read passed the lap check with a word that is not the next one");

  a_held_word_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_fifo_pop_s2 && source_tracked && source_held |-> fifo_lane_lap_ok_s2)
  else $error("deskew fifo read failed the lap check on a word it still holds");

  // the lap tag tells apart only words less than two laps apart
  a_load_within_two_laps :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_fifo_pop_s2 && lane_fifo_load_s2 && load_written |-> load_age <= SEQ_W'(POSITIONS))
  else $error("deskew fifo loaded with a word pushed more than two laps ago");

  a_unwritten_first_lap_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_fifo_pop_s2 && lane_fifo_load_s2 && !lane_fifo_load_ptr_s2[PTR_W-1] && !load_written
      |-> !fifo_lane_lap_ok_s2)
  else $error("deskew fifo read of an entry never written passed the lap check");

endmodule

bind wv_deskew_fifo wv_deskew_fifo_checker #(
    .DEPTH(DEPTH)
) u_deskew_fifo_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lane_fifo_push_s1    (lane_fifo_push_s1),
    .lane_fifo_word_s1    (lane_fifo_word_s1),
    .lane_fifo_crc_ok_s1  (lane_fifo_crc_ok_s1),
    .fifo_lane_wptr_s1    (fifo_lane_wptr_s1),
    .lane_fifo_pop_s2     (lane_fifo_pop_s2),
    .lane_fifo_load_s2    (lane_fifo_load_s2),
    .lane_fifo_load_ptr_s2(lane_fifo_load_ptr_s2),
    .fifo_lane_word_s2    (fifo_lane_word_s2),
    .fifo_lane_crc_ok_s2  (fifo_lane_crc_ok_s2),
    .fifo_lane_lap_ok_s2  (fifo_lane_lap_ok_s2)
);
