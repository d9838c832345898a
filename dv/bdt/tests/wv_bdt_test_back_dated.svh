// index errors, missing words, early frames and strays, counted case by case
class wv_bdt_test_back_dated extends wv_bdt_directed_test;

  longint unsigned seen[COUNTERS];
  int cases;

  function new();
    super.new("back_dated");
    max_cycles = 100000;
  endfunction

  task read_counters();
    for (int k = 0; k < COUNTERS; k++) begin
      bit [31:0] value;
      env.read_reg(counter_address(k), value);
      seen[k] = value;
    end
  endtask

  // counts include the frames before and after the case
  task expect_counts(string what, int frames, int framing, int strays, int lost);
    longint unsigned prior[COUNTERS] = seen;
    settle();
    read_counters();
    check(
        seen[FRAMES_IN] - prior[FRAMES_IN] == frames &&
          seen[FRAMES_OUT] - prior[FRAMES_OUT] == frames &&
          seen[FRAMING_ERR] - prior[FRAMING_ERR] == framing &&
          seen[CRC_ERR] == prior[CRC_ERR] &&
          seen[STRAYS] - prior[STRAYS] == strays &&
          seen[LOST_FRAMES] - prior[LOST_FRAMES] == lost,
        $sformatf(
        "%s: frames in %0d out %0d, framing errors %0d, CRC errors %0d, strays %0d, lost %0d; expected %0d, %0d, %0d, 0, %0d, %0d",
        what,
        seen[FRAMES_IN] - prior[FRAMES_IN],
        seen[FRAMES_OUT] - prior[FRAMES_OUT],
        seen[FRAMING_ERR] - prior[FRAMING_ERR],
        seen[CRC_ERR] - prior[CRC_ERR],
        seen[STRAYS] - prior[STRAYS],
        seen[LOST_FRAMES] - prior[LOST_FRAMES],
        frames,
        frames,
        framing,
        strays,
        lost
        ));
    cases++;
  endtask

  function void push_words(wv_bdt_frame frame, int first, int last);
    for (int w = first; w <= last; w++) env.lane.push_word(frame.data[w], frame.sideband[w]);
  endfunction

  function wv_bdt_frame clean();
    return env.stim.random_frame();
  endfunction

  function void lead(int gap);
    push_words(clean(), 0, WORDS - 1);
    env.lane.push_idle(gap);
  endfunction

  function void tail();
    push_words(clean(), 0, WORDS - 1);
  endfunction

  // after k idle cycles or more, word 0 with index k starts the frame early and the last k words
  // are strays. Closer to the previous frame it is a stray, and word 1 starts the frame.
  task word0_index(int bit_index, int gap);
    wv_bdt_frame frame = clean();
    int k = 1 << bit_index;
    lead(gap);
    frame.data[0][60+bit_index] ^= 1'b1;
    push_words(frame, 0, WORDS - 1);
    tail();
    expect_counts($sformatf("word 0 with index %0d after %0d idle cycles", k, gap), 3, 1,
                  gap >= k ? k : 1, 0);
  endtask

  task word1_index(int bit_index, int gap);
    wv_bdt_frame frame = clean();
    lead(gap);
    frame.data[1][60+bit_index] ^= 1'b1;
    push_words(frame, 0, WORDS - 1);
    tail();
    expect_counts($sformatf("word 1 with index %0d after %0d idle cycles", 1 ^ (1 << bit_index), gap
                  ), 3, 1, 0, bit_index == 0);
  endtask

  // next frame's word 0 in the last slot
  task dropped(int word, int gap);
    wv_bdt_frame frame = clean();
    lead(gap);
    push_words(frame, 0, word - 1);
    push_words(frame, word + 1, WORDS - 1);
    tail();
    tail();
    if (word > 0) begin
      expect_counts($sformatf("word %0d missing, next frame at once", word), 3, 1, WORDS - 1, 1);
    end else if (gap > 0) begin
      expect_counts($sformatf("word 0 missing after %0d idle cycles, next frame at once", gap), 4,
                    1, 0, 0);
    end else begin
      expect_counts("word 0 missing right after a frame, next frame at once", 3, 0, WORDS - 1, 0);
    end
  endtask

  // next frame's word 0 in the given slot
  task early_start(int position);
    wv_bdt_frame frame = clean();
    lead(env.rng.range(0, 3));
    push_words(frame, 0, position - 1);
    tail();
    tail();
    expect_counts($sformatf("word 0 in slot %0d of a running frame", position), 3, 1, position, 1);
  endtask

  task index_zero(int bit_index);
    wv_bdt_frame frame = clean();
    int word = 1 << bit_index;
    lead(env.rng.range(0, 3));
    frame.data[word][60+bit_index] ^= 1'b1;
    push_words(frame, 0, WORDS - 1);
    tail();
    expect_counts($sformatf("word %0d with index 0", word), 3, 1, 0, 1);
  endtask

  // lone word after the previous frame's word-15 slot
  task lone(int index, int after);
    lead(after - 1);
    env.lane.push_word({4'(index), 60'(env.rng.next64())}, 4'(env.rng.next64()));
    env.lane.push_idle(20);
    tail();
    if (after <= index) begin
      expect_counts($sformatf("word %0d alone, %0d cycles after a frame", index, after), 2, 0, 1,
                    0);
    end else begin
      expect_counts($sformatf("word %0d alone, %0d cycles after a frame", index, after), 3, 1, 0,
                    0);
    end
  endtask

  task hole(int word, int gap);
    wv_bdt_frame frame = clean();
    lead(gap);
    push_words(frame, 0, word - 1);
    env.lane.push_idle(1);
    push_words(frame, word + 1, WORDS - 1);
    tail();
    expect_counts($sformatf("rx_valid low in slot %0d after %0d idle cycles", word, gap), 3, 1, 0,
                  0);
  endtask

  // the sixteenth word with index 15 starts a frame
  task strays(int count);
    lead(0);
    repeat (count) env.lane.push_word({4'hF, 60'(env.rng.next64())}, 4'(env.rng.next64()));
    env.lane.push_idle(2);
    tail();
    expect_counts($sformatf("%0d words with index 15 after a frame", count), count > 15 ? 3 : 2,
                  count > 15, count > 15 ? 15 : count, 0);
  endtask

  virtual task body();
    env.set_scoring(env.rng.range(-2000, 2000), env.rng.range(-2000, 2000), 5, 5);
    env.configure(env.random_forest());
    read_counters();
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      int k = 1 << bit_index;
      int gaps[$];
      gaps = {0, k - 1, k, k + 1, 20};
      foreach (gaps[i]) if (i == 0 || gaps[i] != gaps[i-1]) word0_index(bit_index, gaps[i]);
      word1_index(bit_index, 0);
      word1_index(bit_index, 20);
    end
    dropped(WORDS - 1, 0);
    dropped(7, 3);
    dropped(1, 0);
    dropped(0, 0);
    dropped(0, 1);
    for (int position = 1; position < WORDS; position++) early_start(position);
    for (int bit_index = 0; bit_index < 4; bit_index++) index_zero(bit_index);
    lone(1, 1);
    lone(1, 2);
    lone(5, 1);
    lone(5, 5);
    lone(5, 6);
    lone(15, 1);
    lone(15, 15);
    lone(15, 16);
    hole(0, 0);
    hole(0, 4);
    hole(1, 0);
    hole(WORDS - 1, 0);
    strays(15);
    strays(16);
    env.drain();
    env.check_counters();
    check(cases >= 60 && env.model.stat("back-dated") > 0 && env.model.stat("lost") > 0, $sformatf(
          "back_dated: %0d cases, %0d back-dated frames, %0d lost",
          cases,
          env.model.stat(
              "back-dated"
          ),
          env.model.stat(
              "lost"
          )
          ));
  endtask

endclass

initial begin
  static wv_bdt_test_back_dated test = new();
  tests.push_back(test);
end
