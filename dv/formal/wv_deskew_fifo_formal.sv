module wv_deskew_fifo_formal
  import wv_pkg::*;
#(
    parameter  int unsigned DEPTH    = 9,
    parameter  int unsigned MAX_IDLE = DEPTH,
    localparam int unsigned ADDR_W   = $clog2(DEPTH),
    localparam int unsigned PTR_W    = ADDR_W + 1,
    localparam int unsigned COUNT_W  = PTR_W + 1,
    localparam int unsigned AGE_W    = $clog2(4 * DEPTH),
    localparam int unsigned IDLE_W   = $clog2(MAX_IDLE + 2)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      push,
    input logic                      pop,
    input logic                      load,
    input logic                      mark,
    input logic [DATA_W-COUNT_W-1:0] data_rest,
    input logic [    SIDEBAND_W-1:0] sideband
);

  localparam logic [AGE_W-1:0] LAP_AGE = AGE_W'(2 * DEPTH);

  logic                     started = 1'b0;

  // A count names a push modulo four laps, as {half, lap, address}. Every word carries the count
  // of its push in its low data bits and the low bit of that count as its crc result.
  logic       [COUNT_W-1:0] write_count;
  lane_word_t               push_word;
  logic       [  PTR_W-1:0] write_ptr;
  logic       [  PTR_W-1:0] read_ptr;
  lane_word_t               read_word;
  logic                     read_crc_ok;
  logic                     read_lap_ok;
  logic       [  PTR_W-1:0] fill;

  logic       [  PTR_W-1:0] mark_ptr;
  logic       [COUNT_W-1:0] mark_count;
  logic                     mark_far;

  logic                     tracking;
  logic       [COUNT_W-1:0] expect_count;
  logic       [ IDLE_W-1:0] idle;

  logic                     source_tracked;
  logic       [COUNT_W-1:0] source_count;
  logic       [  AGE_W-1:0] source_age;
  logic                     source_held;
  logic                     good_read;

  function automatic logic [COUNT_W-1:0] count_next(input logic [COUNT_W-1:0] count);
    if (count[ADDR_W-1:0] == ADDR_W'(DEPTH - 1)) begin
      return {count[COUNT_W-1:ADDR_W] + 2'd1, ADDR_W'(0)};
    end
    return {count[COUNT_W-1:ADDR_W], count[ADDR_W-1:0] + ADDR_W'(1)};
  endfunction

  function automatic logic [AGE_W-1:0] linear(input logic [COUNT_W-1:0] count);
    return AGE_W'(count[COUNT_W-1:ADDR_W]) * AGE_W'(DEPTH) + AGE_W'(count[ADDR_W-1:0]);
  endfunction

  // pushes since the word of the count was pushed, that push included
  function automatic logic [AGE_W-1:0] age_of(input logic [COUNT_W-1:0] count);
    logic [AGE_W-1:0] now;
    logic [AGE_W-1:0] then;
    now  = linear(write_count);
    then = linear(count);
    return (now >= then) ? now - then : now + AGE_W'(4 * DEPTH) - then;
  endfunction

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  assign push_word = '{data: {data_rest, write_count}, sideband: sideband};

  wv_deskew_fifo #(
      .DEPTH(DEPTH)
  ) u_deskew_fifo (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lane_fifo_push_s1    (push),
      .lane_fifo_word_s1    (push_word),
      .lane_fifo_crc_ok_s1  (write_count[0]),
      .fifo_lane_wptr_s1    (write_ptr),
      .lane_fifo_pop_s2     (pop),
      .lane_fifo_load_s2    (load),
      .lane_fifo_load_ptr_s2(mark_ptr),
      .fifo_lane_rptr_s2    (read_ptr),
      .fifo_lane_word_s2    (read_word),
      .fifo_lane_crc_ok_s2  (read_crc_ok),
      .fifo_lane_lap_ok_s2  (read_lap_ok),
      .fifo_lane_fill_s2    (fill)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count <= '0;
    end else if (push) begin
      write_count <= count_next(write_count);
    end
  end

  // The load pointer is the write position of a pushed word, as the newest word 0 is in the
  // lane unit. Its reset value is the position of the first push.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_ptr   <= '0;
      mark_count <= '0;
      mark_far   <= 1'b0;
    end else if (push && mark) begin
      mark_ptr   <= write_ptr;
      mark_count <= write_count;
      mark_far   <= 1'b0;
    end else if (push && (age_of(mark_count) >= LAP_AGE)) begin
      mark_far <= 1'b1;
    end
  end

  // A chain starts at a load and follows the reads while they pass the lap check. The aligner
  // loads only a word pushed at most two laps ago and reads a lane in sync at least every
  // MAX_IDLE + 1 cycles, so a chain outside those bounds is dropped.
  always_comb begin
    if (load) begin
      source_tracked = !mark_far;
      source_count   = mark_count;
    end else begin
      source_tracked = tracking;
      source_count   = expect_count;
    end
  end

  assign source_age  = age_of(source_count);
  assign source_held = (source_age >= AGE_W'(1)) && (source_age <= AGE_W'(DEPTH));
  assign good_read   = rst_n && pop && source_tracked && read_lap_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      expect_count <= '0;
      idle         <= '0;
    end else if (pop) begin
      tracking     <= source_tracked && read_lap_ok;
      expect_count <= count_next(source_count);
      idle         <= '0;
    end else if (idle == IDLE_W'(MAX_IDLE)) begin
      tracking <= 1'b0;
    end else begin
      idle <= idle + IDLE_W'(1);
    end
  end

  // a good read returns the expected word, still held, with its own crc result
  always_comb begin
    if (good_read) begin
      assert (source_held);
      assert (read_word.data[COUNT_W-1:0] == source_count);
      assert (read_crc_ok == source_count[0]);
    end
  end

  // a word still held passes
  always_comb begin
    if (rst_n && pop && source_tracked && source_held) begin
      assert (read_lap_ok);
    end
  end

  // reachability
  always_comb begin
    if (started) begin
      cover (good_read && !load && (source_age == AGE_W'(DEPTH)));
      cover (good_read && !load && (source_age == AGE_W'(1)));
      cover (good_read && load && (source_age == AGE_W'(DEPTH)));
      cover (rst_n && pop && tracking && !load && !read_lap_ok && (source_age == LAP_AGE));
    end
  end

endmodule
