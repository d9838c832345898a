// helpers shared by the directed tests
virtual class wv_bdt_directed_test extends wv_bdt_test;

  localparam int FEED_AHEAD = 80;
  localparam int MARKER_STEP = 70;

  // planned frames since reset
  longint plan_start[$];
  longint plan_first[$];
  longint plan_last[$];

  // commit access cycles since reset
  longint commits[$];
  longint reset_end;
  int epoch_checked;

  // background traffic draws from its own generator, so the stimulus does not depend on the
  // order of the two threads within a time step
  bit feeding;
  int feed_generation;
  int feed_gap_low;
  int feed_gap_high;
  int feed_back_dated;
  wv_bdt_random feed_rng;
  wv_bdt_stim feed_stim;

  // staging as written, and queued writes
  wv_bdt_forest wanted;
  bit [15:0] staged_addr[$];
  bit [31:0] staged_data[$];
  int marker_pattern[CLASSES][MAX_TREES];
  int marker_offset[CLASSES][MAX_TREES];
  int marker_turn;

  function new(string name);
    super.new(name);
    reset_end = 0;
    epoch_checked = -1;
    feeding = 0;
    feed_generation = 0;
    feed_back_dated = 0;
  endfunction

  // lane

  function longint lane_free();
    return env.now() + longint'(env.lane.queued());
  endfunction

  // words before the first one are left out, which back-dates the start
  function longint push_frame_at(longint s, wv_bdt_frame frame, int first = 0);
    longint free = lane_free();
    if (s < free) s = free;
    env.lane.push_idle(int'(s - free) + first);
    if (first == 0) env.lane.push_frame(frame);
    else for (int w = first; w < WORDS; w++) env.lane.push_word(frame.data[w], frame.sideband[w]);
    while (plan_last.size() > 0 && plan_last[0] < env.now() - 200) begin
      void'(plan_start.pop_front());
      void'(plan_first.pop_front());
      void'(plan_last.pop_front());
    end
    plan_start.push_back(s);
    plan_first.push_back(s + first);
    plan_last.push_back(s + WORDS - 1);
    return s;
  endfunction

  // a frame cut by reset starts again in the first cycle out of reset, because its words are
  // contiguous from its first one
  function void plan_reset();
    longint start[$];
    longint first[$];
    longint last [$];
    reset_end = env.normal_from;
    foreach (plan_first[i]) begin
      if (plan_last[i] < reset_end) continue;
      start.push_back(plan_start[i]);
      first.push_back(plan_first[i] < reset_end ? reset_end : plan_first[i]);
      last.push_back(plan_last[i]);
    end
    plan_start = start;
    plan_first = first;
    plan_last  = last;
    commits.delete();
  endfunction

  function longint first_from(longint cycle, bit back_dated = 0);
    longint best = -1;
    foreach (plan_first[i]) begin
      if (back_dated && plan_first[i] == plan_start[i]) continue;
      if (plan_first[i] >= cycle && (best < 0 || plan_first[i] < best)) best = plan_first[i];
    end
    if (!back_dated) begin
      check(best >= 0, $sformatf("bench: no frame planned from cycle %0d on", cycle));
    end
    return best;
  endfunction

  task feed(int generation);
    while (feeding && generation == feed_generation) begin
      while (env.lane.queued() < FEED_AHEAD) begin
        longint s = lane_free() + feed_rng.range(feed_gap_low, feed_gap_high);
        int first = feed_rng.chance(feed_back_dated) ? feed_rng.range(1, WORDS - 1) : 0;
        void'(push_frame_at(s, feed_stim.random_frame(), first));
      end
      env.wait_cycles(1);
    end
  endtask

  task start_feed(int gap_low, int gap_high);
    feed_gap_low  = gap_low;
    feed_gap_high = gap_high;
    if (feed_rng == null) begin
      feed_rng  = new(env.rng.next64());
      feed_stim = new(feed_rng);
    end
    if (!feeding) begin
      feeding = 1;
      feed_generation++;
      fork
        feed(feed_generation);
      join_none
      env.wait_cycles(1);
    end
  endtask

  task stop_feed();
    feeding = 0;
    feed_generation++;
    env.wait_cycles(1);
  endtask

  task settle();
    while (env.lane.queued() > 0 || !env.apb.idle() || env.model.busy(
        env.now()
    )) begin
      env.wait_cycles(1);
    end
    env.wait_cycles(4);
  endtask

  // commit rule on the plan
  function void commit_timing(longint w, output longint u, output longint e);
    if (feeding) begin
      check(lane_free() > w + 2 * env.depth + 30, $sformatf(
            "bench: lane planned up to cycle %0d only, commit in cycle %0d", lane_free(), w));
    end
    e = -1;
    for (u = w + 1; u <= w + 2 * env.depth + 29; u++) begin
      bit near = 0;
      foreach (plan_first[i]) begin
        if (plan_first[i] == u - 1) begin
          e = u - 1 + env.depth + 6;
          return;
        end
        if (plan_first[i] <= u - 1 && plan_last[i] >= u - env.depth - 8) near = 1;
      end
      if (!near) begin
        e = u;
        return;
      end
    end
    check(0, $sformatf("bench: no cycle takes the commit of cycle %0d", w));
  endfunction

  // APB

  task start_at(longint setup, bit write, bit [15:0] addr, bit [31:0] data,
                output wv_bdt_apb_request request);
    while (!env.apb.idle() && env.now() < setup) env.wait_cycles(1);
    check(env.apb.idle() && env.now() <= setup, $sformatf(
          "bench: transfer planned with setup in cycle %0d, requester busy or late in cycle %0d",
          setup,
          env.now()
          ));
    env.wait_until(setup);
    request = env.apb.start(write, addr, data);
  endtask

  task write_at(longint w, bit [15:0] addr, bit [31:0] data, output wv_bdt_apb_result_t result);
    wv_bdt_apb_request request;
    start_at(w - 1, 1, addr, data, request);
    env.wait_done(request);
    result = request.result;
    check(result.done == w, $sformatf(
          "write of %04h planned for cycle %0d completed in cycle %0d", addr, w, result.done));
  endtask

  task commit_at(inout longint w, output longint u, output longint e);
    wv_bdt_apb_result_t result;
    write_at(w, REG_CTRL, CTRL_COMMIT, result);
    w = result.done;
    commits.push_back(w);
    commit_timing(w, u, e);
  endtask

  task status_at(longint setup, longint w, longint u, longint e, int prior);
    wv_bdt_apb_request request;
    bit [31:0] value;
    bit taken;
    bit pending;
    start_at(setup, 0, REG_STATUS, '0, request);
    env.wait_done(request);
    value   = request.result.rdata;
    taken   = setup > u;
    pending = setup >= w + 1 && setup <= e;
    check(
        value[7:0] == 8'(taken ? prior + 1 : prior) && value[8] == pending &&
          value[9] == (taken || prior > 0) && value[31:10] == 0,
        $sformatf(
        "STATUS read in cycle %0d is %08h: epoch %0d, pending %0d, configured %0d, expected %0d, %0d, %0d (commit in cycle %0d, taken in %0d, copy ends in %0d)",
        setup,
        value,
        value[7:0],
        value[8],
        value[9],
        8'(taken ? prior + 1 : prior),
        pending,
        taken || prior > 0,
        w,
        u,
        e
        ));
  endtask

  task held_write_at(longint setup, bit [15:0] addr, bit [31:0] data, longint w, longint e,
                     output longint done);
    wv_bdt_apb_request request;
    longint expected;
    start_at(setup, 1, addr, data, request);
    env.wait_done(request);
    done = request.result.done;
    expected = setup + 1 > e + 1 ? setup + 1 : e + 1;
    check(done == expected, $sformatf(
          "write of %04h with setup in cycle %0d completed in cycle %0d, expected %0d (commit in cycle %0d, copy ends in %0d)",
          addr,
          setup,
          done,
          expected,
          w,
          e
          ));
    check(done - w <= 2 * env.depth + 29, $sformatf(
          "write of %04h completed %0d cycles after the commit of cycle %0d, bound %0d",
          addr,
          done - w,
          w,
          2 * env.depth + 29
          ));
  endtask

  // models

  function int node_level(int n);
    int level = 0;
    while ((2 << level) - 1 <= n) level++;
    return level;
  endfunction

  function void stage_node(int c, int t, int n, bit [2:0] feature, bit [11:0] threshold);
    if (wanted.node_known[c][t][n] && wanted.feature[c][t][n] == feature &&
        wanted.threshold[c][t][n] == threshold) begin
      return;
    end
    wanted.set_node(c, t, n, feature, threshold);
    staged_addr.push_back(node_address(c, t, n));
    staged_data.push_back(wanted.node_word(c, t, n));
  endfunction

  function void stage_leaf(int c, int t, int j, bit [11:0] value);
    if (wanted.leaf_known[c][t][j] && wanted.leaf[c][t][j] == value) return;
    wanted.set_leaf(c, t, j, value);
    staged_addr.push_back(leaf_address(c, t, j));
    staged_data.push_back(wanted.leaf_word(c, t, j));
  endfunction

  task write_staged();
    foreach (staged_addr[i]) env.write_reg(staged_addr[i], staged_data[i]);
    staged_addr.delete();
    staged_data.delete();
  endtask

  // marker trees send every candidate down the path of their pattern by splitting rank or
  // isolation, which never reach 0xFFF, and their leaf steps exceed a score shift of 6
  function int marker_first();
    return env.trees / 2;
  endfunction

  function bit [11:0] marker_leaf(int j, int offset);
    return 12'(MARKER_STEP * (((j + offset) % 16) - 8));
  endfunction

  function void marker_tree(int c, int t, bit stage);
    for (int n = 0; n < wanted.nodes(); n++) begin
      int level = node_level(n);
      bit right = 1'((marker_pattern[c][t] >> (env.depth - 1 - level)) & 1);
      bit [2:0] feature = c == 0 ? 3'd4 : 3'd3;
      if (stage) stage_node(c, t, n, feature, right ? 12'h000 : 12'hFFF);
      else wanted.set_node(c, t, n, feature, right ? 12'h000 : 12'hFFF);
    end
    for (int j = 0; j < wanted.leaves(); j++) begin
      if (stage) stage_leaf(c, t, j, marker_leaf(j, marker_offset[c][t]));
      else wanted.set_leaf(c, t, j, marker_leaf(j, marker_offset[c][t]));
    end
  endfunction

  function wv_bdt_forest marker_forest();
    wanted = env.random_forest();
    for (int c = 0; c < CLASSES; c++) begin
      for (int t = 0; t < env.trees; t++) begin
        if (t >= marker_first()) begin
          marker_pattern[c][t] = env.rng.below(wanted.leaves());
          marker_offset[c][t]  = env.rng.below(16);
          marker_tree(c, t, 0);
        end else begin
          for (int j = 0; j < wanted.leaves(); j++) begin
            wanted.set_leaf(c, t, j, 12'(env.rng.range(-40, 40)));
          end
        end
      end
      wanted.set_bias(c, 16'(env.rng.range(-300, 300)));
    end
    marker_turn = 0;
    staged_addr.delete();
    staged_data.delete();
    return wanted.copy();
  endfunction

  function bit [31:0] next_bias(int c);
    int value = signed_value(32'(wanted.bias[c]), 16);
    int step = env.rng.range(MARKER_STEP, 3 * MARKER_STEP);
    value = value > 0 ? value - step : value + step;
    wanted.set_bias(c, 16'(value));
    return {16'h0, wanted.bias[c]};
  endfunction

  // the path is complemented so that a copy off by a cycle at any level reaches another leaf
  function void marker_step();
    int t = marker_first() + marker_turn % (env.trees - marker_first());
    marker_turn++;
    for (int c = 0; c < CLASSES; c++) begin
      marker_pattern[c][t] = ~marker_pattern[c][t] & (wanted.leaves() - 1);
      marker_offset[c][t]  = (marker_offset[c][t] + env.rng.range(1, 15)) % 16;
      marker_tree(c, t, 1);
    end
    staged_addr.push_back(bias_address(0));
    staged_data.push_back(next_bias(0));
  endfunction

  // epochs by the commits at or before each first slot
  function void check_epochs();
    for (int i = 0; i < env.model.finished.size(); i++) begin
      wv_bdt_frame_rec frame = env.model.finished[i];
      int applied = 0;
      if (frame.f < reset_end || frame.id <= epoch_checked) continue;
      foreach (commits[k]) if (commits[k] <= frame.f) applied++;
      check(frame.epoch == 8'(applied) && frame.configured == (applied > 0), $sformatf(
            "bench: reference model gives %s, %0d commits since reset at or before its first slot",
            frame.describe(),
            applied
            ));
      epoch_checked = frame.id;
    end
  endfunction

endclass

// commits from 20 cycles before to 20 after a frame's first slot, under back-to-back traffic
class wv_bdt_test_commit_boundary extends wv_bdt_directed_test;

  localparam int SPAN = 20;

  function new();
    super.new("commit_boundary");
    max_cycles = 400000;
  endfunction

  // modes: STATUS in even or odd cycles, held write, reads then held write
  task commit_near(int offset, int mode, bit back_dated = 0);
    int prior = commits.size();
    longint w = first_from(env.now() + 3 - offset, back_dated);
    longint u;
    longint e;
    longint setup;
    longint done;
    while (w < 0) begin
      env.wait_cycles(1);
      w = first_from(env.now() + 3 - offset, back_dated);
    end
    w += offset;
    commit_at(w, u, e);
    case (mode)
      0, 1: begin
        for (setup = w + 1 + mode; setup <= e + 2; setup += 2) status_at(setup, w, u, e, prior);
      end
      2: held_write_at(w + 1, bias_address(1), next_bias(1), w, e, done);
      default: begin
        longint middle = w + 1 + env.rng.below(int'(e - w));
        for (setup = w + 1; setup < middle; setup += 2) status_at(setup, w, u, e, prior);
        held_write_at(env.now(), bias_address(1), next_bias(1), w, e, done);
        status_at(env.now(), w, u, e, prior);
      end
    endcase
    if (env.now() <= e) env.wait_until(e + 1);
  endtask

  task first_commit(int offset, int mode);
    env.set_scoring(0, 0, 6, 6);
    env.write_forest(marker_forest());
    commit_near(offset, mode);
  endtask

  virtual task body();
    int after_reset[$];
    after_reset = {0, -1, 1, 2, -SPAN, SPAN};
    start_feed(0, 0);
    first_commit(0, 2);
    // offset sweeps
    for (int pass = 0; pass < 3; pass++) begin
      for (int offset = -SPAN; offset <= SPAN; offset++) begin
        marker_step();
        write_staged();
        commit_near(offset, pass < 2 ? pass : 2 + (offset & 1));
      end
    end
    // back-dated frames
    feed_back_dated = 50;
    env.wait_cycles(FEED_AHEAD);
    for (int offset = -SPAN; offset <= SPAN; offset++) begin
      marker_step();
      write_staged();
      commit_near(offset, offset & 1, 1);
    end
    feed_back_dated = 0;
    env.wait_cycles(FEED_AHEAD);
    // first commits after reset
    foreach (after_reset[i]) begin
      env.wait_cycles(env.rng.range(0, WORDS - 1));
      check_epochs();
      env.reset_dut(env.rng.range(1, 4));
      plan_reset();
      first_commit(after_reset[i], i % 4);
      marker_step();
      write_staged();
      commit_near(env.rng.range(-SPAN, SPAN), (i + 1) % 4);
    end
    stop_feed();
    env.drain();
    check_epochs();
    env.check_counters();
    check(env.model.stat("commits with a frame"
          ) >= 3 * (2 * SPAN + 1) + 1 + 2 * after_reset.size() && env.model.stat("back-dated") > 0,
          $sformatf(
          "commit_boundary: %0d commits went with a frame, %0d frames were back-dated",
          env.model.stat(
              "commits with a frame"
          ),
          env.model.stat(
              "back-dated"
          )
          ));
  endtask

endclass

initial begin
  static wv_bdt_test_commit_boundary test = new();
  tests.push_back(test);
end
