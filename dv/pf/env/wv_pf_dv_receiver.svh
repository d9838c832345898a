// one frame started by a lane receiver
class wv_pf_rx_frame;
  int lane;
  int id;
  longint s;
  longint f;
  bit taken[WORDS];
  bit [63:0] data[WORDS];
  bit [3:0] sideband[WORDS];
  bit [3:0] expected_lane_id;
  bit framing_error;
  bit crc_error;
  bit lane_id_error;
  bit decided;
  // track frames only
  int slot;
  bit dropped;

  function new(int lane, int id, longint s, longint f);
    this.lane = lane;
    this.id = id;
    this.s = s;
    this.f = f;
    slot = -1;
    dropped = 0;
    decided = 0;
    for (int w = 0; w < WORDS; w++) begin
      taken[w] = 0;
      data[w] = '0;
      sideband[w] = '0;
    end
  endfunction

  function longint c();
    return s + WORDS - 1;
  endfunction

  function bit good();
    return decided && !framing_error && !crc_error && !lane_id_error;
  endfunction

  function bit [15:0] tick();
    return {sideband[0], sideband[1], sideband[2], sideband[3]};
  endfunction

  function bit [11:0] flags();
    return {sideband[5], sideband[6], sideband[7]};
  endfunction

  function string outcome();
    if (!decided) return "undecided";
    if (framing_error) return "framing error";
    if (crc_error) return "CRC error";
    if (lane_id_error) return "lane-ID error";
    return "good";
  endfunction

  function string describe();
    return $sformatf("%s frame %0d (tick %04h, s %0d, f %0d, %s)", lane_name(lane), id, tick(), s,
                     f, outcome());
  endfunction
endclass

// frame start, running frame and checks of one lane, stepped once a cycle
class wv_pf_receiver;
  int lane;
  int frames;
  wv_pf_rx_frame running;
  longint last_c;

  // what the cycle gave
  wv_pf_rx_frame started;
  wv_pf_rx_frame ended;
  bit stray;
  bit lost;

  function new(int lane);
    this.lane = lane;
    frames = 0;
    clear();
  endfunction

  function void clear();
    running = null;
    last_c = NEVER;
    started = null;
    ended = null;
    stray = 0;
    lost = 0;
  endfunction

  function void take(int position, wv_pf_word_t word);
    running.taken[position] = 1;
    running.data[position] = word.data;
    running.sideband[position] = word.sideband;
  endfunction

  // lane_id is the register value held in this cycle
  function void step(longint cycle, wv_pf_word_t word, bit [3:0] lane_id);
    started = null;
    ended = null;
    stray = 0;
    lost = 0;
    if (running != null) begin
      int position = int'(cycle - running.s);
      if (word.valid && word.data[63:60] == 4'(position)) take(position, word);
      else if (word.valid && word.data[63:60] == 4'd0) lost = 1;
    end else if (word.valid) begin
      int position = int'(word.data[63:60]);
      longint start = cycle - position;
      if (start > last_c) begin
        running = new(lane, frames++, start, cycle);
        last_c  = running.c();
        take(position, word);
        started = running;
      end else begin
        stray = 1;
      end
    end
    if (running != null && cycle == running.s + 5) running.expected_lane_id = lane_id;
    if (running != null && cycle == running.c()) begin
      decide(running);
      ended   = running;
      running = null;
    end
  endfunction

  function void decide(wv_pf_rx_frame frame);
    frame.framing_error = 0;
    foreach (frame.taken[w]) if (!frame.taken[w]) frame.framing_error = 1;
    frame.crc_error = !frame.framing_error &&
        carried_crc(frame.sideband) != frame_crc(frame.data, frame.sideband);
    frame.lane_id_error = !frame.framing_error && !frame.crc_error &&
        frame.sideband[4] != frame.expected_lane_id;
    frame.decided = 1;
  endfunction
endclass
