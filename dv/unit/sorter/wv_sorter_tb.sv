module tb;
  import wv_pkg::*;
  import wv_sorter_tb_pkg::*;

  localparam int unsigned SMALL_LIST_LENGTH = 3;
  localparam int unsigned SMALL_NUM_INPUTS = 2;
  localparam int unsigned SMALL_KEY_W = 4;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  typedef wv_sort_stream#(LIST_LEN, NUM_PAIRS, J_W) default_stream_t;
  typedef wv_sort_stream#(SMALL_LIST_LENGTH, SMALL_NUM_INPUTS, SMALL_KEY_W) small_stream_t;

  logic clk;
  logic rst_n;

  // default set
  logic bench_sorter_valid;
  logic bench_sorter_first;
  logic bench_sorter_last;
  cand_t [NUM_PAIRS-1:0] bench_sorter_slots;
  cand_t [LIST_LEN-1:0] sorter_bench_list;
  logic sorter_bench_done;

  // small set
  logic small_sorter_valid;
  logic small_sorter_first;
  logic small_sorter_last;
  cand_t [SMALL_NUM_INPUTS-1:0] small_sorter_slots;
  cand_t [SMALL_LIST_LENGTH-1:0] sorter_small_list;
  logic sorter_small_done;

  wv_sorter dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cand_sorter_valid (bench_sorter_valid),
      .cand_sorter_first (bench_sorter_first),
      .cand_sorter_last  (bench_sorter_last),
      .cand_sorter_slots (bench_sorter_slots),
      .sorter_framer_list(sorter_bench_list),
      .sorter_framer_done(sorter_bench_done)
  );

  wv_sorter #(
      .LIST_LENGTH(SMALL_LIST_LENGTH),
      .NUM_INPUTS (SMALL_NUM_INPUTS),
      .KEY_W      (SMALL_KEY_W)
  ) dut_small (
      .clk               (clk),
      .rst_n             (rst_n),
      .cand_sorter_valid (small_sorter_valid),
      .cand_sorter_first (small_sorter_first),
      .cand_sorter_last  (small_sorter_last),
      .cand_sorter_slots (small_sorter_slots),
      .sorter_framer_list(sorter_small_list),
      .sorter_framer_done(sorter_small_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned errors;
  int unsigned checks;
  int unsigned cycle;
  int unsigned reported;

  function automatic void fail(string text);
    errors++;
    if (reported < 40) begin
      reported++;
      $error("cycle %0d: %s", cycle, text);
    end
  endfunction

  // final lists are due one cycle after the last core row
  default_stream_t default_stream;
  small_stream_t small_stream;
  int unsigned default_due[$];
  default_stream_t::list_t default_due_list[$];
  int unsigned small_due[$];
  small_stream_t::list_t small_due_list[$];
  bit default_open;
  bit small_open;

  function automatic void check_lists();
    bit due;
    due = default_due.size() > 0 && default_due[0] == cycle;
    if (sorter_bench_done !== due)
      fail($sformatf("default set: done is %b, expected %b", sorter_bench_done, due));
    if (due) begin
      default_stream_t::list_t want;
      void'(default_due.pop_front());
      want = default_due_list.pop_front();
      checks++;
      for (int place = 0; place < LIST_LEN; place++) begin
        cand_t got = sorter_bench_list[place];
        if (got.valid !== want[place].valid || (want[place].valid && got !== want[place]))
          fail($sformatf(
               "default set: place %0d is %s, expected %s",
               place,
               cand_text(
                   got
               ),
               cand_text(
                   want[place]
               )
               ));
      end
    end

    due = small_due.size() > 0 && small_due[0] == cycle;
    if (sorter_small_done !== due)
      fail($sformatf("small set: done is %b, expected %b", sorter_small_done, due));
    if (due) begin
      small_stream_t::list_t want;
      void'(small_due.pop_front());
      want = small_due_list.pop_front();
      checks++;
      for (int place = 0; place < SMALL_LIST_LENGTH; place++) begin
        cand_t got = sorter_small_list[place];
        if (got.valid !== want[place].valid || (want[place].valid && got !== want[place]))
          fail($sformatf(
               "small set: place %0d is %s, expected %s",
               place,
               cand_text(
                   got
               ),
               cand_text(
                   want[place]
               )
               ));
      end
    end
  endfunction

  function automatic void drive_default(bit in_reset);
    default_stream_t::cycle_t item;
    if (in_reset || default_stream.items.size() == 0) begin
      bench_sorter_valid = 1'b0;
      bench_sorter_first = 1'b0;
      bench_sorter_last  = 1'b0;
      bench_sorter_slots = '0;
      return;
    end
    item = default_stream.items.pop_front();
    bench_sorter_valid = item.valid;
    bench_sorter_first = item.first;
    bench_sorter_last = item.last;
    bench_sorter_slots = item.slots;
    if (item.valid && item.first) default_open = 1'b1;
    if (item.valid && item.last) begin
      default_open = 1'b0;
      default_due.push_back(cycle + 1);
      default_due_list.push_back(default_stream.expected.pop_front());
    end
  endfunction

  function automatic void drive_small(bit in_reset);
    small_stream_t::cycle_t item;
    if (in_reset || small_stream.items.size() == 0) begin
      small_sorter_valid = 1'b0;
      small_sorter_first = 1'b0;
      small_sorter_last  = 1'b0;
      small_sorter_slots = '0;
      return;
    end
    item = small_stream.items.pop_front();
    small_sorter_valid = item.valid;
    small_sorter_first = item.first;
    small_sorter_last = item.last;
    small_sorter_slots = item.slots;
    if (item.valid && item.first) small_open = 1'b1;
    if (item.valid && item.last) begin
      small_open = 1'b0;
      small_due.push_back(cycle + 1);
      small_due_list.push_back(small_stream.expected.pop_front());
    end
  endfunction

  // ticks follow each other with at least the six idle rows of a real tick
  task automatic make_ticks(int unsigned ticks, int unsigned min_gap, int unsigned max_gap);
    repeat (ticks) begin
      default_stream.add_tick();
      default_stream.add_idle($urandom_range(max_gap, min_gap));
      small_stream.add_tick();
      small_stream.add_idle($urandom_range(max_gap, min_gap));
    end
  endtask

  task automatic run_until_drained();
    while (default_stream.items.size() > 0 || small_stream.items.size() > 0
           || default_due.size() > 0 || small_due.size() > 0) begin
      @(negedge clk);
      check_lists();
      drive_default(1'b0);
      drive_small(1'b0);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog expired");
        return;
      end
    end
  endtask

  // reset in the middle of a tick drops that tick and every list due
  task automatic reset_now(int unsigned cycles);
    @(negedge clk);
    check_lists();
    rst_n = 1'b0;
    if (default_open) default_stream.abort_tick();
    if (small_open) small_stream.abort_tick();
    default_open = 1'b0;
    small_open   = 1'b0;
    default_due.delete();
    default_due_list.delete();
    small_due.delete();
    small_due_list.delete();
    drive_default(1'b1);
    drive_small(1'b1);
    cycle++;
    repeat (cycles) begin
      @(negedge clk);
      if (sorter_bench_done !== 1'b0 || sorter_small_done !== 1'b0) fail("done during reset");
      drive_default(1'b1);
      drive_small(1'b1);
      cycle++;
    end
    rst_n = 1'b1;
  endtask

  initial begin
    string test_name;
    stream_mode_e mode;
    int unsigned ticks;
    int unsigned min_ticks_with_ties;

    rst_n = 1'b0;
    bench_sorter_valid = 1'b0;
    bench_sorter_first = 1'b0;
    bench_sorter_last = 1'b0;
    bench_sorter_slots = '0;
    small_sorter_valid = 1'b0;
    small_sorter_first = 1'b0;
    small_sorter_last = 1'b0;
    small_sorter_slots = '0;
    errors = 0;
    checks = 0;
    cycle = 0;
    reported = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    ticks = 300;
    case (test_name)
      "random": mode = MODE_RANDOM;
      "ties": mode = MODE_TIES;
      "empty": mode = MODE_EMPTY;
      "all_equal": mode = MODE_ALL_EQUAL;
      "full": mode = MODE_FULL;
      "consecutive": mode = MODE_ALTERNATE;
      "extremes": mode = MODE_EXTREMES;
      "reset": mode = MODE_RANDOM;
      default: begin
        $error("unknown test %s", test_name);
        $display("TEST FAILED");
        $finish;
      end
    endcase
    default_stream = new(mode);
    small_stream   = new(mode);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "reset") begin
      repeat (6) begin
        make_ticks(3, 6, 12);
        repeat ($urandom_range(
            40, 5
        )) begin
          @(negedge clk);
          check_lists();
          drive_default(1'b0);
          drive_small(1'b0);
          cycle++;
        end
        reset_now($urandom_range(3, 1));
      end
      make_ticks(4, 6, 12);
    end else begin
      make_ticks(ticks, 6, 20);
    end
    run_until_drained();
    repeat (4) begin
      @(negedge clk);
      check_lists();
      cycle++;
    end

    // the stream must have exercised what the test is named for
    if (checks == 0) fail("no list was checked");
    if ((test_name == "ties" || test_name == "all_equal") && default_stream.ties_made == 0)
      fail("no equal values were made");
    $display("%0d lists checked, %0d candidates, %0d equal values, %0d errors", checks,
             default_stream.cands_made + small_stream.cands_made,
             default_stream.ties_made + small_stream.ties_made, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
