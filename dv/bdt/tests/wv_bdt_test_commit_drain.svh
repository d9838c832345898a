// commits after a lone frame, from its last candidate at level 0 to well after its score stage
class wv_bdt_test_commit_drain extends wv_bdt_directed_test;

  function new();
    super.new("commit_drain");
    max_cycles = 100000;
  endfunction

  task drain_case(int after, bit close, bit reads);
    int prior = commits.size();
    longint s;
    longint c;
    longint w;
    longint u;
    longint e;
    longint later;
    longint quiet;
    longint setup;
    longint done;
    marker_step();
    write_staged();
    s = push_frame_at(lane_free() + 4, env.stim.random_frame());
    c = s + WORDS - 1;
    w = c + after;
    // later frame around the at-once cycle, or far behind
    if (close) later = (w + 1 > c + env.depth + 9 ? w + 1 : c + env.depth + 9) + after % 5 - 2;
    else later = w + 2 * env.depth + 30 + env.rng.below(8);
    later = push_frame_at(later, env.stim.random_frame());
    commit_at(w, u, e);

    // at-once cycle of a lone frame
    if (!close) begin
      longint alone = w + 1 > c + env.depth + 9 ? w + 1 : c + env.depth + 9;
      check(u == alone && e == u, $sformatf(
            "bench: commit of cycle %0d after a frame ending in %0d: rule gives u %0d, e %0d, expected %0d",
            w,
            c,
            u,
            e,
            alone
            ));
    end

    if (reads) begin
      for (setup = w + 1 + after % 2; setup <= e + 2; setup += 2) status_at(setup, w, u, e, prior);
    end else begin
      held_write_at(w + 1, bias_address(1), next_bias(1), w, e, done);
    end
    quiet = later + WORDS + env.depth + 12;
    if (quiet < e + 1) quiet = e + 1;
    if (env.now() < quiet) env.wait_until(quiet);
  endtask

  virtual task body();
    env.set_scoring(0, 0, 6, 6);
    env.write_forest(marker_forest());
    env.wait_cycles(1);
    for (int pass = 0; pass < 2; pass++) begin
      for (int after = 6; after <= 2 * env.depth + 16; after++) begin
        drain_case(after, pass, after % 2 == pass);
      end
    end
    env.drain();
    check_epochs();
    env.check_counters();
    check(env.model.stat("commits at once") >= 2 * env.depth + 11, $sformatf(
          "commit_drain: %0d commits copied at once", env.model.stat("commits at once")));
  endtask

endclass

initial begin
  static wv_bdt_test_commit_drain test = new();
  tests.push_back(test);
end
