// one started frame, from its first slot to its last output word
class wv_bdt_frame_rec;
  int id;
  longint s;
  longint f;
  bit taken[WORDS];
  bit [63:0] data[WORDS];
  bit [3:0] sideband[WORDS];
  wv_bdt_forest forest;
  bit [7:0] epoch;
  bit configured;
  bit framing_error;
  bit crc_error;
  bit lane_id_error;
  int early_words;
  bit scored;
  bit [8:0] results[WORDS];
  int passes[CLASSES];
  wv_bdt_frame sent;

  function longint c();
    return s + WORDS - 1;
  endfunction

  function bit input_error();
    return framing_error || crc_error || lane_id_error;
  endfunction

  function string outcome();
    if (framing_error) return "framing error";
    if (crc_error) return "CRC error";
    if (lane_id_error) return "lane-ID error";
    return "good";
  endfunction

  function string describe();
    return $sformatf(
        "frame %0d (s %0d, f %0d, %s%s, epoch %0d)",
        id,
        s,
        f,
        outcome(),
        configured ? "" : ", unconfigured",
        epoch
    );
  endfunction
endclass

// reference model of the classifier, stepped once a cycle with what was on the pins
class wv_bdt_model;
  int trees;
  int depth;
  bit verbose;

  // registers
  bit [3:0] rx_lane_id;
  bit [3:0] tx_lane_id;
  bit [17:0] pass_thr[CLASSES];
  bit [3:0] shift[CLASSES];
  wv_bdt_forest staging;
  bit [7:0] status_epoch;
  bit status_configured;
  longint unsigned counters[COUNTERS];

  // model of the frames whose first slot is from the last commit on
  wv_bdt_forest active;
  bit [7:0] frame_epoch;
  bit frame_configured;

  // commit between its write and the end of its copy
  bit pending;
  longint pending_w;
  longint pending_u;
  longint pending_e;

  // receiver
  wv_bdt_frame_rec running;
  longint last_c;
  longint last_slot;
  longint last_first;
  longint last_clear;
  bit in_reset;
  int frame_count;
  wv_bdt_frame_rec in_flight[$];
  wv_bdt_frame_rec finished[$];

  // counter events, output words and register values by cycle
  int unsigned events[longint];
  wv_bdt_tx_expect_t expected[longint];
  wv_bdt_held_t held[longint];
  longint last_expected;

  // scenario counts for tests
  int stats[string];

  function new(int trees, int depth);
    this.trees = trees;
    this.depth = depth;
    staging = new(trees, depth);
    active = new(trees, depth);
    last_expected = NEVER;
    frame_count = 0;
    enter_reset(0);
  endfunction

  function void count(string what, int amount = 1);
    if (!stats.exists(what)) stats[what] = 0;
    stats[what] += amount;
  endfunction

  function int stat(string what);
    return stats.exists(what) ? stats[what] : 0;
  endfunction

  // the staging copy may lose its contents in reset
  function void enter_reset(longint cycle);
    in_reset = 1;
    rx_lane_id = RX_LANE_ID_RESET;
    tx_lane_id = TX_LANE_ID_RESET;
    for (int c = 0; c < CLASSES; c++) begin
      pass_thr[c] = '0;
      shift[c] = '0;
    end
    staging.forget();
    status_epoch = 0;
    status_configured = 0;
    foreach (counters[i]) counters[i] = 0;
    frame_epoch = 0;
    frame_configured = 0;
    pending = 0;
    running = null;
    last_c = NEVER;
    last_slot = NEVER;
    last_first = NEVER;
    last_clear = NEVER;
    in_flight.delete();
    events.delete();
    expected.delete();
    if (verbose) note($sformatf("model: reset in cycle %0d", cycle));
  endfunction

  function wv_bdt_held_t current_held();
    wv_bdt_held_t value;
    value.rx_lane_id = rx_lane_id;
    value.tx_lane_id = tx_lane_id;
    for (int c = 0; c < CLASSES; c++) begin
      value.pass_thr[c] = pass_thr[c];
      value.shift[c] = shift[c];
    end
    return value;
  endfunction

  function void schedule(longint cycle, int counter, int unsigned amount = 1);
    longint key = cycle * COUNTERS + counter;
    if (!events.exists(key)) events[key] = 0;
    events[key] += amount;
  endfunction

  function bit pending_in(longint cycle);
    return pending && cycle >= pending_w + 1 && (pending_e == NEVER || cycle <= pending_e);
  endfunction

  // model window decode, kind 0 for a node and 1 for a leaf
  function bit window_decode(bit [15:0] addr, output int kind, output int c, output int t,
                             output int index);
    int offset;
    int tree_offset;
    kind = 0;
    c = 0;
    t = 0;
    index = 0;
    if (addr[1:0] != 0 || addr < MODEL_BASE || addr >= MODEL_BASE + 2 * MODEL_CLASS_STRIDE) return 0;
    offset = int'(addr) - int'(MODEL_BASE);
    c = offset / MODEL_CLASS_STRIDE;
    t = (offset % MODEL_CLASS_STRIDE) / MODEL_TREE_STRIDE;
    tree_offset = offset % MODEL_TREE_STRIDE;
    kind = tree_offset >= MODEL_LEAF_OFFSET;
    index = (tree_offset % MODEL_LEAF_OFFSET) / 4;
    if (t >= trees) return 0;
    return kind != 0 ? index < (1 << depth) : index < (1 << depth) - 1;
  endfunction

  function bit address_error(bit [15:0] addr);
    int kind;
    int c;
    int t;
    int index;
    if (addr[1:0] != 0) return 1;
    if (addr inside {REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_RX_LANE_ID, REG_TX_LANE_ID,
                     REG_JET_PASS_THR, REG_EG_PASS_THR, REG_JET_SHIFT, REG_EG_SHIFT,
                     REG_JET_BIAS, REG_EG_BIAS}) begin
      return 0;
    end
    if (addr >= REG_COUNTER_BASE && addr < REG_COUNTER_BASE + 4 * COUNTERS) return 0;
    return !window_decode(addr, kind, c, t, index);
  endfunction

  // UNKNOWN for an erroneous address in or next to a register that waits, which the
  // specification leaves open
  function int held_write(bit [15:0] addr, bit [31:0] data);
    bit [15:0] word = {addr[15:2], 2'b00};
    bit waiting_word = (word == REG_CTRL && data[0]) || word == REG_JET_BIAS ||
        word == REG_EG_BIAS || (word >= MODEL_BASE && word < MODEL_BASE + 2 * MODEL_CLASS_STRIDE);
    if (!waiting_word) return 0;
    if (address_error(addr)) return UNKNOWN;
    return 1;
  endfunction

  // read value in the current cycle, known unless it is an unwritten staging word
  function bit read_value(bit [15:0] addr, longint cycle, output bit [31:0] value);
    int kind;
    int c;
    int t;
    int index;
    value = '0;
    if (address_error(addr)) return 1;
    case (addr)
      REG_ID: value = ID_VALUE;
      REG_BUILD: value = {8'h0, 8'(LATENCY), 5'h0, 3'(depth), 3'h0, 5'(trees)};
      REG_CTRL: value = '0;
      REG_STATUS: value = {22'h0, status_configured, pending_in(cycle), status_epoch};
      REG_RX_LANE_ID: value = {28'h0, rx_lane_id};
      REG_TX_LANE_ID: value = {28'h0, tx_lane_id};
      REG_JET_PASS_THR: value = {14'h0, pass_thr[0]};
      REG_EG_PASS_THR: value = {14'h0, pass_thr[1]};
      REG_JET_SHIFT: value = {28'h0, shift[0]};
      REG_EG_SHIFT: value = {28'h0, shift[1]};
      REG_JET_BIAS: begin
        value = {16'h0, staging.bias[0]};
        return staging.bias_known[0];
      end
      REG_EG_BIAS: begin
        value = {16'h0, staging.bias[1]};
        return staging.bias_known[1];
      end
      default: begin
        if (addr >= REG_COUNTER_BASE && addr < REG_COUNTER_BASE + 4 * COUNTERS) begin
          value = 32'(counters[(addr-REG_COUNTER_BASE)/4]);
        end else if (window_decode(addr, kind, c, t, index)) begin
          if (kind == 0) begin
            value = staging.node_word(c, t, index);
            return staging.node_known[c][t][index];
          end
          value = staging.leaf_word(c, t, index);
          return staging.leaf_known[c][t][index];
        end
      end
    endcase
    return 1;
  endfunction

  function void apply_write(longint cycle, bit [15:0] addr, bit [31:0] data);
    int kind;
    int c;
    int t;
    int index;
    if (address_error(addr)) return;
    case (addr)
      REG_CTRL: begin
        if (data[1]) begin
          foreach (counters[i]) counters[i] = 0;
          last_clear = cycle;
          count("clears");
        end
        if (data[0]) commit(cycle);
      end
      REG_RX_LANE_ID: rx_lane_id = data[3:0];
      REG_TX_LANE_ID: tx_lane_id = data[3:0];
      REG_JET_PASS_THR: pass_thr[0] = data[17:0];
      REG_EG_PASS_THR: pass_thr[1] = data[17:0];
      REG_JET_SHIFT: shift[0] = data[3:0];
      REG_EG_SHIFT: shift[1] = data[3:0];
      REG_JET_BIAS: staging.set_bias(0, data[15:0]);
      REG_EG_BIAS: staging.set_bias(1, data[15:0]);
      default: begin
        if (window_decode(addr, kind, c, t, index)) begin
          if (kind == 0) staging.set_node(c, t, index, data[14:12], data[11:0]);
          else staging.set_leaf(c, t, index, data[11:0]);
        end
      end
    endcase
  endfunction

  function void commit(longint cycle);
    check(staging.fully_known(), $sformatf(
          "bench: commit in cycle %0d of a staging copy not fully written since reset", cycle));
    active = staging.copy();
    frame_epoch++;
    frame_configured = 1;
    pending = 1;
    pending_w = cycle;
    pending_u = NEVER;
    pending_e = NEVER;
    count("commits");
    if (verbose) note($sformatf("model: commit in cycle %0d, epoch %0d", cycle, frame_epoch));
  endfunction

  // copy cycle u and copy end e
  function void take_commit(longint cycle);
    if (!pending || pending_u != NEVER || cycle < pending_w) return;
    if (last_first == cycle) begin
      pending_u = cycle + 1;
      pending_e = cycle + depth + 6;
      count("commits with a frame");
    end else if (last_slot < cycle - depth - 7) begin
      pending_u = cycle + 1;
      pending_e = cycle + 1;
      count("commits at once");
    end
    // a held transfer completes in e + 1, at most 2D + 29 cycles after w
    if (pending_u != NEVER) begin
      check(pending_e - pending_w <= 2 * depth + 28, $sformatf(
            "model: the copy of the commit in cycle %0d ends in cycle %0d, %0d cycles after it",
            pending_w, pending_e, pending_e - pending_w));
    end
    if (verbose && pending_u != NEVER) begin
      note($sformatf(
           "model: commit of cycle %0d taken in cycle %0d, copy ends in cycle %0d",
           pending_w,
           pending_u,
           pending_e
           ));
    end
  endfunction

  function void take_word(wv_bdt_frame_rec frame, int position, wv_bdt_word_t word);
    frame.taken[position] = 1;
    frame.data[position] = word.data;
    frame.sideband[position] = word.sideband;
  endfunction

  // frame start, lost frames and strays
  function void receive(longint cycle, wv_bdt_word_t word);
    if (running != null) begin
      int position = int'(cycle - running.s);
      if (word.valid && word.data[63:60] == 4'(position)) begin
        take_word(running, position, word);
      end else if (word.valid && word.data[63:60] == 4'd0) begin
        schedule(cycle + 1, LOST_FRAMES);
        running.early_words++;
        count("lost");
      end
      last_slot = cycle;
    end else if (word.valid) begin
      int position = int'(word.data[63:60]);
      longint start = cycle - position;
      if (start > last_c) begin
        wv_bdt_frame_rec frame = new();
        frame.id = frame_count++;
        frame.s = start;
        frame.f = cycle;
        frame.forest = active;
        frame.epoch = frame_epoch;
        frame.configured = frame_configured;
        foreach (frame.taken[k]) begin
          frame.taken[k] = 0;
          frame.data[k] = '0;
          frame.sideband[k] = '0;
        end
        take_word(frame, position, word);
        running = frame;
        last_c = frame.c();
        last_slot = cycle;
        last_first = cycle;
        schedule(cycle + 1, FRAMES_IN);
        count("frames");
        if (position > 0) count("back-dated");
      end else begin
        schedule(cycle + 1, STRAYS);
        count("strays");
      end
    end
  endfunction

  // outcome in the word-15 slot
  function void finish_frame(longint cycle);
    wv_bdt_frame_rec frame = running;
    wv_bdt_frame image = new();
    running = null;
    frame.framing_error = 0;
    foreach (frame.taken[k]) if (!frame.taken[k]) frame.framing_error = 1;
    image.data = frame.data;
    image.sideband = frame.sideband;
    frame.crc_error = !frame.framing_error && !image.crc_ok();
    frame.lane_id_error = 0;
    if (!frame.framing_error && !frame.crc_error) begin
      frame.lane_id_error = frame.sideband[4] != held[frame.s+5].rx_lane_id;
    end
    if (frame.crc_error) schedule(cycle + 1, CRC_ERR);
    if (frame.framing_error || frame.lane_id_error) schedule(cycle + 1, FRAMING_ERR);
    count(frame.outcome());
    if (!frame.configured) count("unconfigured");
    in_flight.push_back(frame);
    if (verbose) note($sformatf("model: %s", frame.describe()));
  endfunction

  // output frame, built once TX_LANE_ID of c + 2 is known
  function void build_output(wv_bdt_frame_rec frame, longint cycle);
    wv_bdt_frame out = new();
    wv_bdt_held_t scoring;
    bit [22:0] region_et = frame.data[0][54:32];
    bit [22:0] em_et = frame.data[1][54:32];
    bit [25:0] ht = frame.data[2][57:32];
    longint first_word = frame.c() + LATENCY;
    frame.scored = !frame.input_error() && frame.configured;
    frame.passes[0] = 0;
    frame.passes[1] = 0;
    if (frame.scored) begin
      check(held.exists(frame.f + depth + 7), $sformatf(
            "bench: no register values for cycle %0d of %s", frame.f + depth + 7, frame.describe()));
      scoring = held[frame.f+depth+7];
      count("scored");
    end
    for (int p = 0; p < WORDS; p++) begin
      int c = p / JETS;
      frame.results[p] = '0;
      if (frame.scored && candidate_valid(p, frame.data[p][59:0])) begin
        wv_bdt_features_t x = candidate_features(p, frame.data[p][59:0], region_et, em_et, ht);
        int score = frame.forest.score(c, x);
        frame.results[p] = result_of(score, scoring.pass_thr[c], scoring.shift[c]);
        frame.passes[c] += frame.results[p][8];
        count("results");
        if (frame.results[p][8]) count("passes");
        if ((score >>> scoring.shift[c]) inside {[-127 : 126]}) count("results not saturated");
        if (score == signed_value(32'(scoring.pass_thr[c]), 18)) count("scores at the pass threshold");
      end
    end

    // payload
    for (int w = 0; w < WORDS; w++) begin
      out.data[w] = {4'(w), frame.data[w][59:0]};
      out.sideband[w] = frame.sideband[w];
    end
    for (int m = 0; m < 4; m++) begin
      out.data[4+m][59:32] = {2'b00, m == 0 ? frame.epoch : 8'h00, frame.results[2*m+1],
                              frame.results[2*m]};
    end
    for (int k = JETS; k < WORDS; k++) out.data[k][59:51] = frame.results[k];

    // sideband
    out.sideband[4] = held[cycle].tx_lane_id;
    out.sideband[5] = 4'h0;
    out.sideband[6] = {1'b0, !frame.configured, frame.input_error(), frame.sideband[6][0]};
    out.seal();
    frame.sent = out;

    for (int w = 0; w < WORDS; w++) begin
      wv_bdt_tx_expect_t word;
      word.data = out.data[w];
      word.sideband = out.sideband[w];
      word.frame = frame.id;
      word.word = w;
      expected[first_word+w] = word;
    end
    last_expected = first_word + WORDS - 1;
    schedule(first_word, FRAMES_OUT);
    if (frame.passes[0] > 0) schedule(first_word + WORDS - 1, JET_PASSES, frame.passes[0]);
    if (frame.passes[1] > 0) schedule(first_word + WORDS - 1, EG_PASSES, frame.passes[1]);
    finished.push_back(frame);
    if (finished.size() > 4096) void'(finished.pop_front());
  endfunction

  function void apply_events(longint cycle);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      longint key = cycle * COUNTERS + counter;
      if (events.exists(key)) begin
        longint unsigned sum;
        if (last_clear == cycle) count({"clear with ", counter_name(counter)});
        sum = counters[counter] + events[key];
        counters[counter] = sum > counter_limit(counter) ? counter_limit(counter) : sum;
        events.delete(key);
      end
    end
  endfunction

  // end of one cycle
  function void update(longint cycle, bit normal, wv_bdt_word_t word, bit write_done,
                       bit [15:0] write_addr, bit [31:0] write_data);
    held[cycle] = current_held();
    if (held.exists(cycle - 64)) held.delete(cycle - 64);
    if (!normal) begin
      if (!in_reset) enter_reset(cycle);
      return;
    end
    in_reset = 0;
    if (write_done) apply_write(cycle, write_addr, write_data);
    apply_events(cycle);
    if (pending && pending_u == cycle) begin
      status_epoch++;
      status_configured = 1;
    end
    receive(cycle, word);
    if (running != null && running.c() == cycle) finish_frame(cycle);
    while (in_flight.size() > 0 && in_flight[0].c() + 2 <= cycle) begin
      build_output(in_flight.pop_front(), cycle);
    end
    take_commit(cycle);
    if (pending && pending_e == cycle) pending = 0;
  endfunction

  function string describe_frame(int id);
    for (int i = finished.size() - 1; i >= 0; i--) begin
      if (finished[i].id == id) return finished[i].describe();
    end
    return $sformatf("frame %0d", id);
  endfunction

  function bit busy(longint cycle);
    return running != null || in_flight.size() > 0 || last_expected >= cycle;
  endfunction
endclass
