// input lane, one queue entry a cycle
class wv_bdt_lane_tx;
  wv_bdt_random rng;
  wv_bdt_stim stim;
  wv_bdt_word_t words[$];
  bit traffic;
  int gap_low;
  int gap_high;
  int fault_percent;
  int junk_percent;
  int frames_sent;
  int faults_sent[FAULT_KINDS];

  function new(wv_bdt_random rng, wv_bdt_stim stim);
    this.rng = rng;
    this.stim = stim;
    traffic = 0;
    gap_low = 0;
    gap_high = 0;
    fault_percent = 0;
    junk_percent = 0;
    frames_sent = 0;
    foreach (faults_sent[i]) faults_sent[i] = 0;
  endfunction

  function void push_idle(int cycles);
    wv_bdt_word_t idle;
    idle.valid = 0;
    idle.data = '0;
    idle.sideband = '0;
    repeat (cycles) words.push_back(idle);
  endfunction

  function void push_word(bit [63:0] data, bit [3:0] sideband);
    wv_bdt_word_t word;
    word.valid = 1;
    word.data = data;
    word.sideband = sideband;
    words.push_back(word);
  endfunction

  function void push_frame(wv_bdt_frame frame, wv_bdt_fault fault = null);
    wv_bdt_frame sent = frame.copy();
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
      if (w == fault.hole_word) push_idle(1);
      else if (w != fault.drop_word) push_word(sent.data[w], sent.sideband[w]);
      if (w == fault.gap_word) push_idle(fault.gap_cycles);
    end
    for (int i = 0; i < fault.strays; i++) push_word({4'hF, 60'(rng.next64())}, 4'(rng.next64()));
    frames_sent++;
    faults_sent[fault.kind]++;
  endfunction

  // a gap cycle may carry a word with a random index, which starts a back-dated frame or is a stray
  function void push_random_frame();
    wv_bdt_fault fault = null;
    repeat (rng.range(gap_low, gap_high)) begin
      if (junk_percent > 0 && rng.chance(junk_percent)) push_word(rng.next64(), 4'(rng.next64()));
      else push_idle(1);
    end
    if (fault_percent > 0 && rng.chance(fault_percent)) fault = stim.random_fault();
    push_frame(stim.random_frame(), fault);
  endfunction

  function wv_bdt_word_t next();
    wv_bdt_word_t word;
    if (words.size() == 0 && traffic) push_random_frame();
    if (words.size() == 0) push_idle(1);
    word = words.pop_front();
    return word;
  endfunction

  function void flush();
    words.delete();
  endfunction

  function int queued();
    return words.size();
  endfunction
endclass
