// frames whose results change when a candidate is scored with any part of the other class
class wv_bdt_test_classes extends wv_bdt_directed_test;

  localparam int FRAMES = 12;
  localparam int TRIES = 400;

  int pass_thr[CLASSES];
  int shift[CLASSES];

  function new();
    super.new("classes");
    max_cycles = 100000;
  endfunction

  function int mixed_score(wv_bdt_forest forest, int nodes, int leaves, int bias,
                           wv_bdt_features_t x);
    int total = signed_value(32'(forest.bias[bias]), 16);
    for (int t = 0; t < forest.trees; t++) begin
      total += signed_value(32'(forest.leaf[leaves][t][forest.leaf_index(nodes, t, x)]), 12);
    end
    return total;
  endfunction

  function bit [8:0] result_with(int score, int c);
    return result_of(score, 18'(pass_thr[c]), 4'(shift[c]));
  endfunction

  function bit class_bound(wv_bdt_forest forest, int p, bit [59:0] payload, bit [22:0] region_et,
                           bit [22:0] em_et, bit [25:0] ht);
    int c = p / JETS;
    int other = 1 - c;
    wv_bdt_features_t x = candidate_features(p, payload, region_et, em_et, ht);
    bit [8:0] own = result_with(mixed_score(forest, c, c, c, x), c);
    return own != result_with(
        mixed_score(forest, other, c, c, x), c
    ) && own != result_with(
        mixed_score(forest, c, other, c, x), c
    ) && own != result_with(
        mixed_score(forest, c, c, other, x), c
    ) && own != result_with(
        mixed_score(forest, c, c, c, x), other
    );
  endfunction

  // candidates are drawn again until each part of the class matters, null when none is found
  function wv_bdt_frame bound_frame(wv_bdt_forest forest);
    wv_bdt_frame frame = env.stim.random_frame();
    bit [22:0] region_et = frame.data[0][54:32];
    bit [22:0] em_et = frame.data[1][54:32];
    bit [25:0] ht = frame.data[2][57:32];
    for (int p = 0; p < WORDS; p++) begin
      bit [59:0] payload;
      int tries = 0;
      do begin
        payload = p < JETS ? env.stim.random_jet() : env.stim.random_eg();
        if (p < JETS) payload[30] = 1'b1;
        else payload[50] = 1'b1;
        tries++;
      end while (!class_bound(
          forest, p, payload, region_et, em_et, ht
      ) && tries < TRIES);
      if (tries == TRIES) return null;
      frame.set_payload(p, payload);
    end
    frame.set_sums(region_et, em_et, ht);
    frame.seal();
    return frame;
  endfunction

  // small leaves, class settings far apart
  function wv_bdt_forest class_forest();
    wv_bdt_forest forest = env.random_forest();
    int sign = env.rng.chance(50) ? 1 : -1;
    for (int c = 0; c < CLASSES; c++) begin
      for (int t = 0; t < env.trees; t++) begin
        for (int j = 0; j < forest.leaves(); j++) begin
          forest.set_leaf(c, t, j, 12'(env.rng.range(-150, 150)));
        end
      end
      forest.set_bias(c, 16'((c == 0 ? sign : -sign) * env.rng.range(300, 700)));
    end
    pass_thr[0] = env.rng.range(-200, 200);
    pass_thr[1] = pass_thr[0] + (env.rng.chance(50) ? 1 : -1) * env.rng.range(100, 200);
    shift[0] = env.rng.range(3, 5);
    shift[1] = shift[0] == 5 ? 4 : shift[0] + 1;
    return forest;
  endfunction

  virtual task body();
    for (int phase = 0; phase < 2; phase++) begin
      wv_bdt_forest forest;
      wv_bdt_frame  frames [$];
      // a small forest can hide a class swap from every candidate, so another one is drawn
      for (int attempt = 0; attempt < 20 && frames.size() < FRAMES; attempt++) begin
        forest = class_forest();
        frames.delete();
        for (int i = 0; i < FRAMES; i++) begin
          wv_bdt_frame frame = bound_frame(forest);
          if (frame == null) break;
          frames.push_back(frame);
        end
      end
      check(frames.size() == FRAMES,
            "bench: no forest found under which every candidate depends on its class");
      env.set_scoring(pass_thr[0], pass_thr[1], shift[0], shift[1]);
      env.configure(forest);
      foreach (frames[i]) void'(push_frame_at(lane_free(), frames[i]));
      settle();
    end
    env.drain();
    env.check_counters();
    check(env.model.stat("scored") == 2 * FRAMES, $sformatf(
          "classes: %0d of %0d frames scored", env.model.stat("scored"), 2 * FRAMES));
  endtask

endclass

initial begin
  static wv_bdt_test_classes test = new();
  tests.push_back(test);
end
