// transmitter of one input lane, words placed at absolute cycles
class wv_pf_lane_tx;
  int lane;
  wv_pf_random rng;
  wv_pf_word_t words[longint];
  longint tail;
  longint current;
  int frames_sent;
  int overlaps;
  int faults_sent[FAULT_KINDS];

  function new(int lane, wv_pf_random rng);
    this.lane = lane;
    this.rng = rng;
    tail = 0;
    current = -1;
    frames_sent = 0;
    overlaps = 0;
    foreach (faults_sent[i]) faults_sent[i] = 0;
  endfunction

  // first cycle that a test can still fill
  function longint earliest();
    return current + 1;
  endfunction

  function void put(longint cycle, bit [63:0] data, bit [3:0] sideband);
    wv_pf_word_t word;
    if (cycle <= current) begin
      check(0, $sformatf("bench: lane %0d word placed in cycle %0d, already sent", lane, cycle));
      return;
    end
    if (words.exists(cycle)) overlaps++;
    word.valid = 1;
    word.data = data;
    word.sideband = sideband;
    words[cycle] = word;
    if (cycle + 1 > tail) tail = cycle + 1;
  endfunction

  function void put_idle(longint cycle);
    if (words.exists(cycle)) words.delete(cycle);
    if (cycle + 1 > tail) tail = cycle + 1;
  endfunction

  // queue-style calls from the next free cycle on
  function longint next_free();
    return tail > earliest() ? tail : earliest();
  endfunction

  function void push_word(bit [63:0] data, bit [3:0] sideband);
    put(next_free(), data, sideband);
  endfunction

  function void push_idle(int cycles);
    longint from = next_free();
    tail = from + cycles;
  endfunction

  function void push_junk(int cycles, int percent);
    longint from = next_free();
    for (int i = 0; i < cycles; i++) begin
      if (rng.chance(percent)) put(from + i, rng.next64(), 4'(rng.next64()));
    end
    tail = from + cycles;
  endfunction

  function longint push_frame(wv_pf_frame frame, wv_pf_fault fault = null);
    return place_frame(next_free(), frame, fault);
  endfunction

  // the frame's word 0 in cycle s unless the fault moves it; returns the cycle after its last word
  function longint place_frame(longint s, wv_pf_frame frame, wv_pf_fault fault = null);
    wv_pf_frame sent = frame.copy();
    longint cycle = s;
    if (fault == null) fault = new();
    if (fault.lane_id >= 0) begin
      sent.sideband[4] = 4'(fault.lane_id);
      sent.seal();
    end
    if (fault.flip_word >= 0) begin
      if (fault.flip_bit < 64) sent.data[fault.flip_word][fault.flip_bit] ^= 1'b1;
      else sent.sideband[fault.flip_word][fault.flip_bit-64] ^= 1'b1;
    end
    if (fault.index_word >= 0) sent.data[fault.index_word][60+fault.index_bit] ^= 1'b1;
    for (int w = 0; w < WORDS; w++) begin
      if (w == fault.hole_word || w < fault.first) begin
        put_idle(cycle);
        cycle++;
      end else if (w != fault.drop_word) begin
        put(cycle, sent.data[w], sent.sideband[w]);
        cycle++;
      end
      if (w == fault.gap_word) begin
        for (int i = 0; i < fault.gap_cycles; i++) put_idle(cycle + i);
        cycle += fault.gap_cycles;
      end
    end
    for (int i = 0; i < fault.strays; i++) begin
      put(cycle, {4'hF, 60'(rng.next64())}, 4'(rng.next64()));
      cycle++;
    end
    frames_sent++;
    faults_sent[fault.kind]++;
    return cycle;
  endfunction

  function wv_pf_word_t next(longint cycle);
    wv_pf_word_t word;
    current = cycle;
    if (words.exists(cycle)) begin
      word = words[cycle];
      words.delete(cycle);
    end else begin
      word.valid = 0;
      word.data = '0;
      word.sideband = '0;
    end
    return word;
  endfunction

  function void flush();
    words.delete();
    tail = earliest();
  endfunction

  function bit pending();
    return words.size() > 0 || tail > earliest();
  endfunction
endclass
