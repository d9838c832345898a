// one word that a spy source presents, with whether the bench knows its contents
typedef struct {
  longint cycle;
  bit known;
  bit [63:0] data;
  bit [3:0] sideband;
  bit first;
} wv_spy_word_t;

// a SPY_CTRL write, taking effect at the end of its access cycle
typedef struct {
  longint cycle;
  bit [31:0] data;
} wv_spy_write_t;

// SPY_CTRL as it stands at the end of a cycle
typedef struct {
  longint cycle;
  bit [6:0] control;
  bit busy;
  bit done;
} wv_spy_state_t;

// the spy buffer, stepped one cycle at a time from the streams that the bench saw, the SPY_CTRL
// writes and the resets
class wv_spy;
  localparam int ENTRIES = 128;
  localparam int SOURCES = LANES + 1;
  localparam int SOURCE_TX = LANES;
  localparam int HISTORY = 8;

  bit enable;
  wv_spy_word_t words[SOURCES][$];
  wv_spy_write_t writes[$];
  longint resets[$];
  wv_spy_state_t history[$];
  longint processed;

  // register and capture
  bit [6:0] control;
  bit busy;
  bit done;
  bit started;
  int source;
  int length;
  int next_entry;
  longint last_word;

  // the spy buffer is not reset, and its contents are unknown after a reset
  bit entry_known[ENTRIES];
  bit [63:0] entry_data[ENTRIES];
  bit [3:0] entry_sideband[ENTRIES];

  function new(bit enable);
    this.enable = enable;
    processed = -1;
    foreach (entry_known[e]) entry_known[e] = 0;
    clear_state();
  endfunction

  function void clear_state();
    control = '0;
    busy = 0;
    done = 0;
    started = 0;
    length = 0;
    next_entry = 0;
    last_word = -1;
  endfunction

  // sources 0 to 7 present row k of a tick in the cycle after its read, source 8 each tx word
  function void present(int stream, longint cycle, bit known, bit [63:0] data, bit [3:0] sideband,
                        bit first);
    wv_spy_word_t word;
    if (!enable) return;
    word.cycle = cycle;
    word.known = known;
    word.data = known ? data : '0;
    word.sideband = known ? sideband : '0;
    word.first = first;
    words[stream].push_back(word);
  endfunction

  function void write(longint cycle, bit [31:0] data);
    wv_spy_write_t request;
    if (!enable) return;
    request.cycle = cycle;
    request.data = data;
    writes.push_back(request);
  endfunction

  function void reset(longint cycle);
    if (enable) resets.push_back(cycle);
  endfunction

  // every cycle up to the given one, once its words and writes are all known
  function void advance(longint upto);
    if (!enable) return;
    for (longint cycle = processed + 1; cycle <= upto; cycle++) step(cycle);
    for (int k = 0; k < SOURCES; k++) begin
      while (words[k].size() > 0 && words[k][0].cycle <= processed) void'(words[k].pop_front());
    end
  endfunction

  function void step(longint cycle);
    wv_spy_state_t state;
    bit finishing = busy && started && next_entry == length && last_word == cycle - 1;
    bit arming = 0;
    foreach (writes[i]) if (writes[i].cycle == cycle && writes[i].data[8]) arming = 1;

    // a word presented in the access cycle of an ARM is recorded by neither capture, like a word 0
    if (busy && !arming && source < SOURCES && next_entry < length) begin
      for (int i = 0; i < words[source].size() && words[source][i].cycle <= cycle; i++) begin
        wv_spy_word_t word = words[source][i];
        if (word.cycle != cycle) continue;
        if (!started && word.first) started = 1;
        if (started && next_entry < length) record(word);
      end
    end

    // end of the cycle: BUSY clears a cycle after the last word, then any ARM, then any reset
    if (finishing) begin
      busy = 0;
      done = 1;
    end
    while (writes.size() > 0 && writes[0].cycle <= cycle) begin
      wv_spy_write_t request = writes.pop_front();
      control = request.data[6:0];
      if (request.data[8]) begin
        busy = 1;
        done = 0;
        started = 0;
        source = request.data[3:0];
        length = WORDS * (int'(request.data[6:4]) + 1);
        next_entry = 0;
        last_word = -1;
      end
    end
    while (resets.size() > 0 && resets[0] <= cycle) begin
      void'(resets.pop_front());
      foreach (entry_known[e]) entry_known[e] = 0;
      clear_state();
    end
    processed = cycle;

    state.cycle = cycle;
    state.control = control;
    state.busy = busy;
    state.done = done;
    history.push_back(state);
    if (history.size() > HISTORY) void'(history.pop_front());
  endfunction

  function void record(wv_spy_word_t word);
    entry_known[next_entry] = word.known;
    entry_data[next_entry] = word.data;
    entry_sideband[next_entry] = word.sideband;
    next_entry++;
    last_word = word.cycle;
  endfunction

  // SPY_CTRL during the setup cycle of a read, which is what it was at the end of the cycle before
  function bit state_at(longint setup, output wv_spy_state_t state);
    if (!enable) return 0;
    foreach (history[i]) begin
      if (history[i].cycle == setup - 1) begin
        state = history[i];
        return 1;
      end
    end
    return 0;
  endfunction

  function bit control_at(longint setup, output bit [31:0] value);
    wv_spy_state_t state;
    value = '0;
    if (!state_at(setup, state)) return 0;
    value = {14'h0, state.done, state.busy, 9'h0, state.control};
    return 1;
  endfunction

  // PSLVERR of a read of the spy window: 1 or 0, or UNKNOWN
  function int window_error(longint setup);
    wv_spy_state_t state;
    if (!state_at(setup, state)) return UNKNOWN;
    return state.busy ? 1 : 0;
  endfunction

  function bit entry(int e, output bit [63:0] data, output bit [3:0] sideband);
    data = entry_data[e];
    sideband = entry_sideband[e];
    return entry_known[e];
  endfunction

  // value of a read of the spy window that completes without error
  function bit window_read(bit [15:0] addr, longint setup, output bit [31:0] value);
    int e = int'((addr - 16'h2000) >> 4);
    bit [63:0] data;
    bit [3:0] sideband;
    value = '0;
    if (window_error(setup) != 0 || !entry(e, data, sideband)) return 0;
    case (addr[3:2])
      2'd0: value = data[31:0];
      2'd1: value = data[63:32];
      default: value = {28'h0, sideband};
    endcase
    return 1;
  endfunction
endclass
