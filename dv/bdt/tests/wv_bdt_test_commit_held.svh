// staging writes and further commits while a commit is pending
class wv_bdt_test_commit_held extends wv_bdt_directed_test;

  int longest;
  int at_bound;

  function new();
    super.new("commit_held");
    max_cycles = 150000;
  endfunction

  function bit [31:0] word_of(wv_bdt_forest forest, bit [15:0] addr);
    int offset = int'(addr) - int'(MODEL_BASE);
    int c = offset / MODEL_CLASS_STRIDE;
    int t = (offset % MODEL_CLASS_STRIDE) / MODEL_TREE_STRIDE;
    int inner = offset % MODEL_TREE_STRIDE;
    int index = (inner % MODEL_LEAF_OFFSET) / 4;
    if (addr == REG_JET_BIAS) return {16'h0, forest.bias[0]};
    if (addr == REG_EG_BIAS) return {16'h0, forest.bias[1]};
    if (inner >= MODEL_LEAF_OFFSET) return forest.leaf_word(c, t, index);
    return forest.node_word(c, t, index);
  endfunction

  task read_staging(bit [15:0] addr, bit [31:0] expected, string when);
    bit [31:0] value;
    env.read_reg(addr, value);
    check(value == expected, $sformatf(
          "staging read of %04h %s: %08h, expected %08h", addr, when, value, expected));
  endtask

  function void waited(longint done, longint w);
    if (done - w > longest) longest = int'(done - w);
    if (done - w == 2 * env.depth + 29) at_bound++;
  endfunction

  // first staged word read, written while pending, read again
  task held_staging(longint w, longint e, bit read_first);
    wv_bdt_forest old = wanted.copy();
    bit [15:0] addr;
    bit [31:0] data;
    longint done;
    marker_step();
    addr = staged_addr[0];
    data = staged_data[0];
    if (read_first) read_staging(addr, word_of(old, addr), "while the commit is pending");
    held_write_at(env.now(), addr, data, w, e, done);
    waited(done, w);
    read_staging(addr, data, "after the held write");
    void'(staged_addr.pop_front());
    void'(staged_data.pop_front());
    write_staged();
  endtask

  task held_commit(longint w, longint e, bit [31:0] ctrl, output longint held, output longint u2,
                   output longint e2);
    wv_bdt_apb_request request;
    start_at(env.now(), 1, REG_CTRL, ctrl, request);
    env.wait_done(request);
    held = request.result.done;
    check(held == e + 1, $sformatf(
          "commit held by the commit of cycle %0d completed in cycle %0d, expected %0d",
          w,
          held,
          e + 1
          ));
    check(held - w <= 2 * env.depth + 29, $sformatf(
          "commit held %0d cycles after the commit of cycle %0d, bound %0d",
          held - w,
          w,
          2 * env.depth + 29
          ));
    waited(held, w);
    commits.push_back(held);
    commit_timing(held, u2, e2);
  endtask

  // transfers that are never held
  task free_transfers(longint w, longint u, longint e, int prior);
    int turn = 0;
    while (env.now() <= e) begin
      wv_bdt_apb_result_t result;
      bit [31:0] value;
      case (turn % 7)
        0: env.write(REG_RX_LANE_ID, {28'h0, RX_LANE_ID_RESET}, result);
        1: env.write(REG_TX_LANE_ID, 32'(env.rng.next64()), result);
        2: env.write(REG_JET_SHIFT, 32'd6, result);
        3: env.write(REG_CTRL, CTRL_COUNT_CLEAR, result);
        4: env.read(counter_address(env.rng.below(COUNTERS)), value, result);
        5:
        env.read(node_address(env.rng.below(CLASSES), env.rng.below(env.trees), 0), value, result);
        default: env.write(REG_EG_PASS_THR, 32'h0, result);
      endcase
      check(result.waits == 0, $sformatf(
            "transfer %0d with setup in cycle %0d waited %0d cycles for the commit of cycle %0d",
            turn % 7,
            result.setup,
            result.waits,
            w
            ));
      turn++;
      if (env.now() <= e) status_at(env.now(), w, u, e, prior);
    end
  endtask

  // scenarios: held staging write, held commit, two held commits, held commit with counter
  // clear, transfers that are not held
  task round(int offset, int scenario);
    int prior = commits.size();
    longint w = first_from(env.now() + 3 - offset) + offset;
    longint u;
    longint e;
    longint w2;
    longint u2;
    longint e2;
    longint w3;
    longint u3;
    longint e3;
    commit_at(w, u, e);
    case (scenario)
      0: held_staging(w, e, offset % 2 == 0);
      1: begin
        held_commit(w, e, CTRL_COMMIT, w2, u2, e2);
        held_staging(w2, e2, 1);
      end
      2: begin
        held_commit(w, e, CTRL_COMMIT, w2, u2, e2);
        held_commit(w2, e2, CTRL_COMMIT, w3, u3, e3);
        status_at(env.now(), w3, u3, e3, prior + 2);
        held_staging(w3, e3, 0);
      end
      3: begin
        held_commit(w, e, CTRL_COMMIT | CTRL_COUNT_CLEAR, w2, u2, e2);
        held_staging(w2, e2, 1);
      end
      default: begin
        free_transfers(w, u, e, prior);
        marker_step();
        write_staged();
      end
    endcase
    settle_commits();
  endtask

  task settle_commits();
    longint u;
    longint e;
    if (commits.size() == 0) return;
    commit_timing(commits[$], u, e);
    if (env.now() <= e) env.wait_until(e + 1);
  endtask

  // epoch wrap
  task wrap_epoch();
    longint u;
    longint e;
    for (int i = 0; i < 260; i++) begin
      int prior = commits.size();
      longint w = env.now() + 1;
      commit_at(w, u, e);
      if (i % 64 == 63 || i >= 254) status_at(w + 1 + i % 2, w, u, e, prior);
    end
    void'(push_frame_at(lane_free() + 1, env.stim.random_frame()));
  endtask

  virtual task body();
    env.set_scoring(0, 0, 6, 6);
    env.write_forest(marker_forest());
    longest  = 0;
    at_bound = 0;

    // random gaps
    start_feed(0, 30);
    for (int i = 0; i < 15; i++) round(env.rng.range(-3, 20), i % 5);

    // D + 7 idle cycles between frames and a commit right after a first slot give the longest
    // wait the specification allows
    start_feed(env.depth + 7, env.depth + 7);
    env.wait_cycles(FEED_AHEAD);
    for (int i = 0; i < 6; i++) round(1, i % 4);

    // copy at once
    start_feed(env.depth + 8, env.depth + 8);
    env.wait_cycles(FEED_AHEAD);
    for (int i = 0; i < 4; i++) round(1, i % 4);

    // back to back
    start_feed(0, 0);
    env.wait_cycles(FEED_AHEAD);
    for (int i = 0; i < 10; i++) round(env.rng.range(-20, 20), i % 5);

    stop_feed();
    settle();
    wrap_epoch();
    env.drain();
    check_epochs();
    env.check_counters();
    note(
        $sformatf(
        "commit_held: longest wait %0d cycles after the commit, %0d at the bound", longest, at_bound
        ));
    check(at_bound > 0, $sformatf(
          "commit_held: no wait reached the bound of %0d cycles", 2 * env.depth + 29));
    check(env.model.stat("commits at once") > 0 && env.model.stat("commits with a frame") > 0,
          "commit_held: copies at once and with a frame expected");
  endtask

endclass

initial begin
  static wv_bdt_test_commit_held test = new();
  tests.push_back(test);
end
