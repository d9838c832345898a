// one frame on the classifier's input lane, and what became of it
class wv_chain_frame;
  longint s;
  longint f;
  longint c;
  bit [63:0] data[WORDS];
  bit [3:0] sideband[WORDS];
  bit taken[WORDS];
  bit framing_error;
  bit crc_error;
  bit lane_id_error;
  bit [8:0] results[WORDS];
  bit [7:0] epoch;
  bit configured;
  wv_frame expected;
  wv_frame actual;
  bit received;

  function bit input_error();
    return framing_error || crc_error || lane_id_error;
  endfunction

  function void payloads(output bit [59:0] payload[WORDS]);
    foreach (payload[w]) payload[w] = taken[w] ? data[w][59:0] : '0;
  endfunction
endclass

class wv_chain_commit;
  longint w;
  wv_chain_weights weights;
endclass

// the classifier's output frames from its interface specification: input frames, settings, commits
// and the result of every candidate
class wv_chain_model;
  int trees;
  int depth;
  wv_chain_weights staging;
  bit node_known[CLASSES][MAX_TREES][MAX_NODES];
  bit leaf_known[CLASSES][MAX_TREES][MAX_LEAVES];
  bit bias_known[CLASSES];
  wv_chain_commit commits[$];
  wv_value_change rx_lane_id[$];
  wv_value_change tx_lane_id[$];
  wv_value_change pass_thr[CLASSES][$];
  wv_value_change shift[CLASSES][$];

  wv_chain_frame frames[$];
  wv_chain_frame due[$];
  wv_chain_frame finished[$];
  wv_chain_frame running;
  longint last_c;
  longint out_of_reset;

  // output lane
  wv_frame out_frame;
  int out_word;
  longint out_start;
  int frames_checked;

  function new(int trees, int depth);
    this.trees = trees;
    this.depth = depth;
    staging = new();
    reset(0);
  endfunction

  static function wv_value_change change_at(longint cycle, int unsigned value);
    wv_value_change change = new();
    change.cycle = cycle;
    change.value = value;
    return change;
  endfunction

  // the value held after the writes that completed by the given cycle
  static function int unsigned value_at(wv_value_change changes[$], longint cycle);
    int unsigned value = changes[0].value;
    foreach (changes[i]) if (changes[i].cycle <= cycle) value = changes[i].value;
    return value;
  endfunction

  // the block leaves reset in the given cycle; staging keeps its words but not what the model knew
  function void reset(longint cycle);
    out_of_reset = cycle;
    commits.delete();
    rx_lane_id.delete();
    tx_lane_id.delete();
    rx_lane_id.push_back(change_at(cycle, RX_LANE_ID_RESET_VALUE));
    tx_lane_id.push_back(change_at(cycle, TX_LANE_ID_RESET_VALUE));
    for (int cls = 0; cls < CLASSES; cls++) begin
      pass_thr[cls].delete();
      shift[cls].delete();
      pass_thr[cls].push_back(change_at(cycle, 0));
      shift[cls].push_back(change_at(cycle, 0));
      bias_known[cls] = 0;
    end
    foreach (node_known[i, j, k]) node_known[i][j][k] = 0;
    foreach (leaf_known[i, j, k]) leaf_known[i][j][k] = 0;
    frames.delete();
    due.delete();
    finished.delete();
    running  = null;
    last_c   = cycle - 1000;
    out_word = -1;
  endfunction

  // rx pins of one cycle
  function void rx_step(longint t, bit valid, bit [63:0] data, bit [3:0] sideband);
    int index = int'(data[63:60]);
    if (t < out_of_reset) return;
    if (running != null && t <= running.c) begin
      if (valid && index == int'(t - running.s)) take(running, index, data, sideband);
    end else if (valid) begin
      longint s = t - index;

      // a back-dated start inside the previous frame is a stray
      if (s > last_c) begin
        running   = new();
        running.s = s;
        running.f = t;
        running.c = s + WORDS - 1;
        foreach (running.taken[w]) running.taken[w] = 0;
        last_c = running.c;
        frames.push_back(running);
        take(running, index, data, sideband);
      end
    end
    if (running != null && t == running.c) begin
      finish_input(running);
      running = null;
    end
  endfunction

  function void take(wv_chain_frame frame, int k, bit [63:0] data, bit [3:0] sideband);
    frame.data[k] = data;
    frame.sideband[k] = sideband;
    frame.taken[k] = 1;
  endfunction

  // outcome in c + 1, with the lane ID expected in s + 5
  function void finish_input(wv_chain_frame frame);
    wv_frame taken = new();
    foreach (taken.data[w]) begin
      taken.data[w] = frame.taken[w] ? frame.data[w] : '0;
      taken.sideband[w] = frame.taken[w] ? frame.sideband[w] : '0;
      if (!frame.taken[w]) frame.framing_error = 1;
    end
    if (!frame.framing_error) begin
      frame.crc_error = !taken.crc_ok();
      frame.lane_id_error = !frame.crc_error &&
          taken.lane_id() != 4'(value_at(rx_lane_id, frame.s + 4));
    end
    due.push_back(frame);
  endfunction

  // NODE and LEAF addresses of both classes, 0x4000 to 0xBFFF
  static function bit model_window(bit [15:0] addr, output int cls, output int tree,
                                   output int index, output bit leaf);
    cls   = addr[15:14] == 2'b10 ? CLASS_EG : CLASS_JET;
    tree  = addr[13:10];
    leaf  = addr[9];
    index = addr[8:2];
    return addr[15:14] == 2'b01 || addr[15:14] == 2'b10;
  endfunction

  // PSLVERR of an access, from the register map
  function bit expected_slverr(bit [15:0] addr);
    int cls;
    int tree;
    int index;
    bit leaf;
    if (addr[1:0] != 0) return 1;
    if (model_window(addr, cls, tree, index, leaf)) begin
      if (tree >= trees) return 1;
      if (leaf) return index >= (1 << depth);
      return index >= (1 << depth) - 1;
    end
    case (addr)
      BDT_ID, BDT_BUILD, BDT_CTRL, BDT_STATUS, BDT_RX_LANE_ID, BDT_TX_LANE_ID, BDT_JET_PASS_THR,
      BDT_EG_PASS_THR, BDT_JET_SHIFT, BDT_EG_SHIFT, BDT_JET_BIAS, BDT_EG_BIAS, BDT_FRAMES_IN,
      BDT_FRAMES_OUT, BDT_CRC_ERR, BDT_FRAMING_ERR, BDT_STRAYS, BDT_LOST_FRAMES, BDT_JET_PASSES,
      BDT_EG_PASSES:
      return 0;
      default: return 1;
    endcase
  endfunction

  function void write_effect(bit [15:0] addr, bit [31:0] data, longint w);
    int cls;
    int tree;
    int index;
    bit leaf;
    if (expected_slverr(addr)) return;
    if (model_window(addr, cls, tree, index, leaf)) begin
      if (leaf) begin
        staging.leaf[cls][tree][index] = sign_extend(data, LEAF_BITS);
        leaf_known[cls][tree][index]   = 1;
      end else begin
        staging.node[cls][tree][index] = data[14:0];
        node_known[cls][tree][index]   = 1;
      end
      return;
    end
    case (addr)
      BDT_CTRL: begin
        if (data[0]) begin
          wv_chain_commit commit = new();
          commit.w = w;
          commit.weights = staging.copy();
          commits.push_back(commit);
        end
      end
      BDT_RX_LANE_ID: rx_lane_id.push_back(change_at(w, data[3:0]));
      BDT_TX_LANE_ID: tx_lane_id.push_back(change_at(w, data[3:0]));
      BDT_JET_PASS_THR: pass_thr[CLASS_JET].push_back(change_at(w, data[17:0]));
      BDT_EG_PASS_THR: pass_thr[CLASS_EG].push_back(change_at(w, data[17:0]));
      BDT_JET_SHIFT: shift[CLASS_JET].push_back(change_at(w, data[3:0]));
      BDT_EG_SHIFT: shift[CLASS_EG].push_back(change_at(w, data[3:0]));
      BDT_JET_BIAS, BDT_EG_BIAS: begin
        cls = addr == BDT_EG_BIAS ? CLASS_EG : CLASS_JET;
        staging.bias[cls] = sign_extend(data, BIAS_BITS);
        bias_known[cls] = 1;
      end
      default: ;
    endcase
  endfunction

  // the output frame of an input frame, from the commits before its first slot and the settings of
  // the cycles that the specification names
  function void expect_frame(wv_chain_frame frame);
    bit [59:0] payload[WORDS];
    wv_chain_weights weights;
    int count = 0;
    int thr[CLASSES];
    int shifts[CLASSES];
    bit scored;
    foreach (commits[i]) begin
      if (commits[i].w <= frame.f) begin
        count++;
        weights = commits[i].weights;
      end
    end
    frame.epoch = 8'(count);
    frame.configured = count > 0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      thr[cls] = sign_extend(value_at(pass_thr[cls], frame.f + depth + 6), SCORE_BITS);
      shifts[cls] = int'(value_at(shift[cls], frame.f + depth + 6));
    end
    frame.payloads(payload);
    scored = frame.configured && !frame.input_error();
    for (int k = 0; k < WORDS; k++) begin
      int cls = k < JETS ? CLASS_JET : CLASS_EG;
      int unsigned x[NUM_FEATURES];
      frame.results[k] = '0;
      if (scored && candidate_valid(payload[k], k)) begin
        candidate_features(payload, k, x);
        frame.results[k] = result_field(weights.score(cls, x, trees, depth), thr[cls], shifts[cls]);
      end
    end
    frame.expected = new();
    for (int w = 0; w < WORDS; w++) begin
      bit [59:0] word = payload[w];
      if (w >= EG_FIRST_WORD) word[59:51] = frame.results[w];
      if (w >= RESULT_FIRST_WORD && w < EG_FIRST_WORD) begin
        int m = w - RESULT_FIRST_WORD;
        word[59:32] = '0;
        word[40:32] = frame.results[2*m];
        word[49:41] = frame.results[2*m+1];
        if (m == 0) word[57:50] = frame.epoch;
      end
      frame.expected.data[w] = {4'(w), word};
      frame.expected.sideband[w] = frame.taken[w] ? frame.sideband[w] : '0;
    end
    begin
      bit [11:0] flags = {
        frame.expected.sideband[5], frame.expected.sideband[6], frame.expected.sideband[7]
      };
      flags[11:5] = '0;
      flags[5] = frame.input_error();
      flags[6] = !frame.configured;
      frame.expected.set_flags(flags);
    end
    frame.expected.set_lane_id(4'(value_at(tx_lane_id, frame.c + 1)));
    frame.expected.seal();
  endfunction

  // score of a candidate of a frame as taken so far, with the model that applies to the frame;
  // 0 when the candidate, its frame's sums or the model are not there
  function bit early_score(wv_chain_frame frame, int k, output int score);
    wv_chain_weights weights = null;
    bit [59:0] payload[WORDS];
    int unsigned x[NUM_FEATURES];
    foreach (commits[i]) if (commits[i].w <= frame.f) weights = commits[i].weights;
    if (weights == null || !frame.taken[0] || !frame.taken[1] || !frame.taken[2] || !frame.taken[k])
      return 0;
    frame.payloads(payload);
    if (!candidate_valid(payload[k], k)) return 0;
    candidate_features(payload, k, x);
    score = weights.score(k < JETS ? CLASS_JET : CLASS_EG, x, trees, depth);
    return 1;
  endfunction

  function int pass_thr_now(int cls);
    return sign_extend(value_at(pass_thr[cls], 64'h7FFF_FFFF_FFFF_FFFF), SCORE_BITS);
  endfunction

  function int shift_now(int cls);
    return int'(value_at(shift[cls], 64'h7FFF_FFFF_FFFF_FFFF));
  endfunction

  // tx pins of one cycle
  function void tx_step(longint t, logic valid, logic [63:0] data, logic [3:0] sideband);
    if (t < out_of_reset) return;
    if (valid === 1'b1) begin
      bit [3:0] index = data[63:60];
      if (out_word < 0) begin
        if (index != 0) begin
          check(0, $sformatf(
                "classifier tx word with index %0d outside a frame in cycle %0d", index, t));
          return;
        end
        out_frame = new();
        out_word  = 0;
        out_start = t;
      end else begin
        check(index == 4'(out_word), $sformatf(
              "classifier tx word %0d of the frame from cycle %0d has index %0d",
              out_word,
              out_start,
              index
              ));
      end
      check(!$isunknown(data) && !$isunknown(sideband), $sformatf(
            "classifier tx word %0d in cycle %0d is not fully known", out_word, t));
      out_frame.data[out_word] = data;
      out_frame.sideband[out_word] = sideband;
      out_word++;
      if (out_word == WORDS) begin
        out_word = -1;
        check(out_frame.crc_ok(), $sformatf(
              "classifier frame from cycle %0d: CRC %08h, computed %08h",
              out_start,
              out_frame.crc_field(),
              out_frame.compute_crc()
              ));
        frame_received(out_frame, out_start);
      end
    end else if (valid !== 1'b0) begin
      check(0, $sformatf("classifier tx_valid unknown in cycle %0d", t));
    end else if (out_word >= 0) begin
      check(
          0, $sformatf(
          "classifier tx_valid low after %0d words of the frame from cycle %0d", out_word, out_start
          ));
      out_word = -1;
    end

    // a frame is missing once its word 0 is late
    while (due.size() > 0 && due[0].c + BDT_LATENCY < t &&
           (out_word < 0 || out_start != due[0].c + BDT_LATENCY)) begin
      check(0, $sformatf(
            "no classifier frame for the input frame with word-0 slot %0d, due in cycle %0d",
            due[0].s,
            due[0].c + BDT_LATENCY
            ));
      void'(due.pop_front());
    end
  endfunction

  function void frame_received(wv_frame frame, longint start);
    wv_chain_frame expected;
    string label;
    if (due.size() == 0) begin
      check(0, $sformatf("unexpected classifier frame, word 0 in cycle %0d", start));
      return;
    end
    expected = due.pop_front();
    label = $sformatf("classifier frame of slot %0d (word 0 in cycle %0d)", expected.s, start);
    check(start == expected.c + BDT_LATENCY, $sformatf(
          "%s: word 0 %0d cycles after the word-15 slot, expected %0d",
          label,
          start - expected.c,
          BDT_LATENCY
          ));
    expect_frame(expected);
    expected.actual   = frame;
    expected.received = 1;
    compare(expected, frame, label);
    finished.push_back(expected);
    frames_checked++;
  endfunction

  static function bit [8:0] result_in(wv_frame frame, int k);
    if (k >= EG_FIRST_WORD) return frame.data[k][59:51];
    if (k % 2 == 0) return frame.data[RESULT_FIRST_WORD+k/2][40:32];
    return frame.data[RESULT_FIRST_WORD+k/2][49:41];
  endfunction

  function void compare(wv_chain_frame frame, wv_frame actual, string label);
    wv_frame expected = frame.expected;
    for (int k = 0; k < WORDS; k++) begin
      check(result_in(actual, k) == frame.results[k], $sformatf(
            "%s candidate %0d: result %03h, expected %03h",
            label,
            k,
            result_in(
                actual, k
            ),
            frame.results[k]
            ));
    end
    check(actual.data[RESULT_FIRST_WORD][57:50] == frame.epoch, $sformatf(
          "%s: epoch %0d, expected %0d", label, actual.data[RESULT_FIRST_WORD][57:50], frame.epoch
          ));
    check(actual.flags() == expected.flags(), $sformatf(
          "%s: flags %03h, expected %03h", label, actual.flags(), expected.flags()));
    check(actual.lane_id() == expected.lane_id(), $sformatf(
          "%s: lane ID %0d, expected %0d", label, actual.lane_id(), expected.lane_id()));
    check(actual.tick() == expected.tick(), $sformatf(
          "%s: tick number %04h, expected %04h", label, actual.tick(), expected.tick()));
    for (int w = 0; w < WORDS; w++) begin
      check(actual.data[w] == expected.data[w], $sformatf(
            "%s word %0d: %016h, expected %016h", label, w, actual.data[w], expected.data[w]));
    end
  endfunction

endclass
