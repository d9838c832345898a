class wv_lane_tx;
  int lane;
  wv_lane_word_t words[$];
  longint tail;

  function new(int lane);
    this.lane = lane;
    tail = 0;
  endfunction

  // a word no earlier than the given cycle and after every word already scheduled
  function longint push_word(longint cycle, bit [63:0] data, bit [3:0] sideband, int tag = -1);
    wv_lane_word_t word;
    word.cycle = cycle > tail ? cycle : tail;
    word.data = data;
    word.sideband = sideband;
    word.tag = tag;
    words.push_back(word);
    tail = word.cycle + 1;
    return word.cycle;
  endfunction

  // a frame from the given cycle, with an optional gap after one word, and optionally one word left
  // out, one word sent twice, or the words after a given one left out
  function void push_frame(wv_frame frame, longint cycle, int gap_word, int gap_cycles, int tag,
                           output longint first, output longint last, input int drop_word = -1,
                           input int repeat_word = -1, input int last_word = WORDS - 1);
    longint next = cycle;
    first = -1;
    last  = -1;
    for (int w = 0; w <= last_word; w++) begin
      if (w != drop_word) begin
        for (int copy = 0; copy < (w == repeat_word ? 2 : 1); copy++) begin
          longint placed = push_word(next, frame.data[w], frame.sideband[w], tag);
          if (first < 0) first = placed;
          last = placed;
          next = placed + 1;
        end
      end
      if (w == gap_word) next += gap_cycles;
    end
  endfunction

  function void flush(longint now);
    words.delete();
    tail = now + 1;
  endfunction

  function bit idle();
    return words.size() == 0;
  endfunction

  function void word_at(longint now, output bit valid, output bit [63:0] data,
                        output bit [3:0] sideband, output int tag);
    valid = 0;
    data = '0;
    sideband = '0;
    tag = -1;
    while (words.size() > 0 && words[0].cycle < now) begin
      check(0, $sformatf("lane %0d: word for cycle %0d scheduled too late", lane, words[0].cycle));
      void'(words.pop_front());
    end
    if (words.size() > 0 && words[0].cycle == now) begin
      wv_lane_word_t word = words.pop_front();
      valid = 1;
      data = word.data;
      sideband = word.sideband;
      tag = word.tag;
    end
    if (tail < now + 1) tail = now + 1;
  endfunction
endclass
