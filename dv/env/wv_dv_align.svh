// one input lane as the aligner sees it: every word that arrived, its write-side checks and its
// read position
class wv_align_lane;
  int lane;
  longint word_cycle[$];
  bit [63:0] word_data[$];
  bit [3:0] word_sideband[$];
  int word_tag[$];
  longint base;
  longint count;
  longint word0_seq[$];
  longint ordered_word0_seq[$];

  // write side
  bit expect_zero;
  bit in_frame;
  int last_index;
  longint frame_first;
  int run_length;
  bit have_good;
  longint last_good_e;
  bit [15:0] last_good_tick;
  wv_good_frame_t good_frames[$];
  longint breaks[$];

  // read side, and whether the lane was due at the start of the last two ticks read (bit 0 the
  // last)
  bit in_sync;
  longint position;
  bit [1:0] due_before;

  function new(int lane);
    this.lane = lane;
    reset();
  endfunction

  function void reset();
    word_cycle.delete();
    word_data.delete();
    word_sideband.delete();
    word_tag.delete();
    word0_seq.delete();
    ordered_word0_seq.delete();
    good_frames.delete();
    breaks.delete();
    base = 0;
    count = 0;
    expect_zero = 1;
    in_frame = 0;
    last_index = 0;
    frame_first = 0;
    run_length = 0;
    have_good = 0;
    in_sync = 0;
    position = 0;
    due_before = '0;
  endfunction

  function longint cycle_of(longint seq);
    return word_cycle[seq-base];
  endfunction

  function bit [63:0] data_of(longint seq);
    return word_data[seq-base];
  endfunction

  function bit [3:0] sideband_of(longint seq);
    return word_sideband[seq-base];
  endfunction

  function int tag_of(longint seq);
    return word_tag[seq-base];
  endfunction

  function bit has_word(longint seq);
    return seq >= base && seq < count;
  endfunction

  // words that arrived by the end of the given cycle
  function longint arrived_by(longint cycle);
    longint n = count;
    for (int i = word_cycle.size() - 1; i >= 0 && word_cycle[i] > cycle; i--) n--;
    return n;
  endfunction

  // the newest word 0 in order, so a word whose index was corrupted to 0 is never taken
  function longint newest_word0(longint cycle);
    for (int i = ordered_word0_seq.size() - 1; i >= 0; i--) begin
      if (has_word(ordered_word0_seq[i]) && cycle_of(ordered_word0_seq[i]) <= cycle)
        return ordered_word0_seq[i];
    end
    return -1;
  endfunction

  // the FIFO holds the last nine words that arrived up to two cycles before the read
  function bit in_place(longint seq, longint read_cycle);
    longint written = arrived_by(read_cycle - 2);
    return seq >= 0 && seq < written && seq >= written - 9 && has_word(seq);
  endfunction

  function bit read_good(longint seq, longint read_cycle, int row);
    bit [63:0] data;
    if (!in_place(seq, read_cycle)) return 0;
    data = data_of(seq);
    return data[63:60] == 4'(row);
  endfunction

  // CRC of the words from the newest word 0 up to the given word, as the write side checks it
  function bit crc_ok(longint last);
    wv_frame frame;
    longint  first = -1;
    for (int i = word0_seq.size() - 1; i >= 0; i--) begin
      if (word0_seq[i] <= last) begin
        first = word0_seq[i];
        break;
      end
    end
    if (first < 0 || last - first != WORDS - 1 || !has_word(first)) return 0;
    frame = new();
    for (int w = 0; w < WORDS; w++) begin
      frame.data[w] = data_of(first + w);
      frame.sideband[w] = sideband_of(first + w);
    end
    return frame.crc_ok();
  endfunction

  function void add_break(longint cycle);
    run_length = 0;
    breaks.push_back(cycle);
    if (breaks.size() > 16) void'(breaks.pop_front());
  endfunction

  // one word on the pins, with the in-order tracking of the write side
  function void arrive(longint cycle, bit [63:0] data, bit [3:0] sideband, int tag);
    int index = data[63:60];
    bit broken = 0;
    word_cycle.push_back(cycle);
    word_data.push_back(data);
    word_sideband.push_back(sideband);
    word_tag.push_back(tag);
    count++;
    if (word_cycle.size() > 64) begin
      void'(word_cycle.pop_front());
      void'(word_data.pop_front());
      void'(word_sideband.pop_front());
      void'(word_tag.pop_front());
      base++;
    end

    if (index == 0) begin
      word0_seq.push_back(count - 1);
      if (word0_seq.size() > 8) void'(word0_seq.pop_front());
      broken = !expect_zero;
      if (!broken) ordered_word0_seq.push_back(count - 1);
      if (ordered_word0_seq.size() > 8) void'(ordered_word0_seq.pop_front());
      in_frame = 1;
      frame_first = count - 1;
      last_index = 0;
    end else if (in_frame && last_index == index - 1) begin
      last_index = index;
    end else begin
      broken   = 1;
      in_frame = 0;
    end

    if (index == WORDS - 1 && !broken) begin
      wv_frame frame = new();
      for (int w = 0; w < WORDS; w++) begin
        frame.data[w] = data_of(frame_first + w);
        frame.sideband[w] = sideband_of(frame_first + w);
      end
      in_frame = 0;
      if (frame.crc_ok() && frame.lane_id() == 4'(lane)) begin
        wv_good_frame_t good;
        if (have_good && cycle - last_good_e == WORDS && frame.tick() == last_good_tick + 16'd1)
          run_length = run_length < 16 ? run_length + 1 : 16;
        else run_length = 1;
        have_good = 1;
        last_good_e = cycle;
        last_good_tick = frame.tick();
        good.e = cycle;
        good.tick = frame.tick();
        good.run = run_length;
        good_frames.push_back(good);
        if (good_frames.size() > 8) void'(good_frames.pop_front());
      end else broken = 1;
    end
    if (broken) add_break(cycle);
    expect_zero = broken || index == WORDS - 1;
  endfunction

  // the newest good frame that makes the lane ready at a decision
  function bit ready(longint t_previous, longint t_now, output wv_good_frame_t good);
    int found = -1;
    for (int i = good_frames.size() - 1; i >= 0; i--) begin
      if (good_frames[i].e <= t_now - 2) begin
        found = i;
        break;
      end
    end
    if (found < 0) return 0;
    good = good_frames[found];
    if (good.e < t_previous - 1) return 0;
    foreach (breaks[i]) if (breaks[i] > good.e && breaks[i] <= t_now - 2) return 0;
    return 1;
  endfunction
endclass

// transaction-level model of the aligner, written from the Alignment section of the specification;
// it follows the words on the pins and gives every tick read as a slot
class wv_align;
  wv_model model;
  wv_align_lane lanes[LANES];
  int state;
  longint idle_from;

  // cycles from which the aligner is in run and out of it, and the last cycle stepped
  longint run_entries[$];
  longint run_exits[$];
  longint collect_entries[$];
  longint idle_entries[$];
  longint last_step;

  // start-up
  longint first_good;
  longint collect_end;
  bit [7:0] taking;
  wv_good_frame_t taken[LANES];
  longint first_row0;
  bit [15:0] first_tick;
  bit [7:0] startup_set;
  int read_point;

  // run
  longint row0;
  longint next_row0;
  bit [15:0] count_tick;
  bit [15:0] next_count;
  bit [7:0] join_next;
  bit [7:0] move_next;
  bit next_stretched;
  bit next_moved;
  bit [7:0] enabled_now;
  bit [7:0] enabled_next;
  bit [7:0] in_sync_start;
  bit [7:0] due_start;
  int delays[LANES];
  longint t_previous;
  bit first_tick_read;
  bit realign_pending;
  bit decided;
  int surplus_count;
  int index;
  wv_slot current;

  // planned slots of the stimuli, by tag
  wv_slot planned[int];

  // statistics for the tests
  int stretches;
  int stretch_sizes[$];
  int skips;
  int skip_sizes[$];
  int restarts;
  int adoptions;
  int starts;
  int refusals[LANES];
  int slips[LANES];
  int joins[LANES];
  int waits[LANES];
  int join_delays[$];

  localparam int IDLE = 0;
  localparam int COLLECT = 1;
  localparam int RUN = 2;

  function new(wv_model model);
    this.model = model;
    foreach (lanes[k]) lanes[k] = new(k);
    reset(0);
  endfunction

  function void reset(longint release_cycle);
    foreach (lanes[k]) lanes[k].reset();
    foreach (planned[tag]) planned[tag].dropped = 1;
    planned.delete();
    go_idle(release_cycle);
    index = 0;
  endfunction

  function void go_idle(longint cycle);
    if (state == RUN) run_exits.push_back(cycle);
    idle_entries.push_back(cycle);
    state = IDLE;
    idle_from = cycle;
    first_good = -1;
    collect_end = -1;
    first_row0 = -1;
    taking = '0;
    realign_pending = 0;
    foreach (lanes[k]) lanes[k].in_sync = 0;
  endfunction

  function bit [7:0] enabled_in(longint cycle);
    return model.lane_enable_at(cycle - 1);
  endfunction

  // whether the aligner is in run in the given cycle, once the model has stepped through it
  function bit run_known(longint cycle, output bit in_run);
    longint entry = -1;
    longint leave = -1;
    in_run = 0;
    if (cycle > last_step) return 0;
    foreach (run_entries[i]) if (run_entries[i] <= cycle) entry = run_entries[i];
    foreach (run_exits[i]) if (run_exits[i] <= cycle) leave = run_exits[i];
    in_run = entry > leave;
    return 1;
  endfunction

  // STATUS state and in-sync mask during a cycle, once the model knows them: in run, the lanes in
  // sync at the start of the last tick of the run whose row 0 was read before the cycle, less those
  // that slipped or were disabled from t + 3 on; out of run, none
  function bit status_at(longint cycle, output bit [1:0] status_state, output bit [7:0] in_sync);
    longint idle = -1;
    longint collect = -1;
    longint entry = -1;
    wv_slot last;
    in_sync = '0;
    if (cycle > last_step) return 0;
    foreach (idle_entries[i])
    if (idle_entries[i] <= cycle && idle_entries[i] > idle) idle = idle_entries[i];
    foreach (collect_entries[i]) if (collect_entries[i] <= cycle) collect = collect_entries[i];
    foreach (run_entries[i]) if (run_entries[i] <= cycle) entry = run_entries[i];
    if (entry > idle && entry > collect) status_state = RUN;
    else if (collect > idle) status_state = COLLECT;
    else status_state = IDLE;
    if (status_state != RUN) return 1;
    foreach (model.done[i]) begin
      wv_slot slot = model.done[i];
      longint row0 = slot.t_cycle + ROW0_READ;
      if (slot.t_cycle < model.reset_cycle || slot.dropped && !slot.received) continue;
      if (row0 >= entry && row0 + 1 <= cycle) last = slot;
    end
    if (last == null) return 1;
    if (last.t_cycle + 2 > last_step) return 0;
    in_sync = ~last.out_of_sync;
    if (cycle >= last.t_cycle + 3)
      in_sync &= ~(last.slip_event | ~model.lane_enable_at(last.t_cycle + 1));
    return 1;
  endfunction

  function bit run_starts_at(longint cycle);
    foreach (run_entries[i]) if (run_entries[i] == cycle) return 1;
    return 0;
  endfunction

  // 1 in run, 0 out of run, or UNKNOWN; a cycle not yet stepped is judged from the present state,
  // since run lasts to its exit, idle lasts a cycle at least and collect lasts to its first row 0
  function int run_state_at(longint cycle);
    bit in_run;
    longint pending_exit = -1;
    if (run_known(cycle, in_run)) return in_run;
    foreach (run_exits[i]) if (run_exits[i] > last_step) pending_exit = run_exits[i];
    if (pending_exit >= 0)
      return cycle < pending_exit ? 1 : (cycle < pending_exit + 2 ? 0 : UNKNOWN);
    case (state)
      RUN:  return 1;
      IDLE: return cycle <= last_step + 2 ? 0 : UNKNOWN;
      default: begin
        if (first_row0 >= 0) return cycle >= first_row0;
        return cycle <= last_step + 2 ? 0 : UNKNOWN;
      end
    endcase
  endfunction

  function bit in_sync(int lane);
    return lanes[lane].in_sync;
  endfunction

  // read delay of a lane in sync at row 0 of the current tick
  function int read_delay(int lane);
    if (!lanes[lane].in_sync) return -1;
    return delays[lane];
  endfunction

  // an event of the current tick may be counted near the given cycle
  function bit event_near(longint cycle);
    return state == RUN && row0 + 16 <= cycle + 2;
  endfunction

  // t of the next tick read once the decision is made and before its row 0, or UNKNOWN
  function longint upcoming_t(longint cycle);
    if (state != RUN || !decided || realign_pending || cycle < row0) return UNKNOWN;
    return next_row0 + 13;
  endfunction

  function void plan(int tag, wv_slot slot);
    planned[tag] = slot;
  endfunction

  function void arrive(longint cycle, int lane, bit [63:0] data, bit [3:0] sideband, int tag);
    lanes[lane].arrive(cycle, data, sideband, tag);
  endfunction

  // the aligner in one cycle; the pins of that cycle have already arrived
  function void step(longint cycle);
    bit realign = 0;
    last_step = cycle;
    foreach (model.realigns[i]) if (model.realigns[i] == cycle) realign = 1;

    // row 0 of the first tick is read in the cycle that collect ends, so a realign then lets the
    // tick complete
    if (realign) begin
      if (state == RUN && (cycle <= row0 + 15 || cycle == next_row0)) realign_pending = 1;
      else if (!(state == COLLECT && cycle == first_row0)) begin
        go_idle(cycle + 1);
        return;
      end
    end
    case (state)
      IDLE: step_idle(cycle);
      COLLECT: step_collect(cycle);
      default: step_run(cycle);
    endcase
    if (realign && state == RUN) realign_pending = 1;
  endfunction

  // a good frame whose word 15 arrived two cycles ago on a lane enabled now
  function void step_idle(longint cycle);
    bit [7:0] enabled = enabled_in(cycle);
    if (cycle < idle_from) return;
    for (int k = 0; k < LANES; k++) begin
      if (!enabled[k]) continue;
      foreach (lanes[k].good_frames[i]) begin
        if (lanes[k].good_frames[i].e == cycle - 2 && cycle - 2 >= idle_from - 2)
          first_good = cycle - 2;
      end
    end
    if (first_good >= 0) begin
      state = COLLECT;
      collect_entries.push_back(first_good + 3);
      collect_end = first_good + 17;
      taking = '0;
      take_frames(cycle);
    end
  endfunction

  function void step_collect(longint cycle);
    take_frames(cycle);
    if (cycle == collect_end) choose_set();
    if (cycle == first_row0) begin
      state = RUN;
      run_entries.push_back(cycle);
      starts++;
      count_tick = first_tick;
      next_row0 = cycle;
      first_tick_read = 1;
      surplus_count = 0;
      enabled_next = enabled_in(cycle - 1);
      join_next = startup_set;
      move_next = '0;
      next_stretched = 0;
      next_moved = 0;

      // the ticks that rule 3 looks back at are those of the run, as t' is for the first tick read
      foreach (lanes[k]) begin
        lanes[k].in_sync = 0;
        lanes[k].due_before = '0;
      end
      start_tick(cycle);
      present_row(cycle);
    end
  endfunction

  // lanes whose good frame ends in the first 16 cycles of collect take part
  function void take_frames(longint cycle);
    bit [7:0] enabled = enabled_in(cycle);
    for (int k = 0; k < LANES; k++) begin
      foreach (lanes[k].good_frames[i]) begin
        wv_good_frame_t good = lanes[k].good_frames[i];
        if (good.e == cycle - 2 && good.e >= first_good && good.e <= first_good + 15 && enabled[k]
            && !taking[k]) begin
          taking[k] = 1;
          taken[k]  = good;
        end
      end
    end
  endfunction

  function void choose_set();
    longint placed[LANES];
    int reference = -1;
    int best_size = 0;
    longint e_read;
    longint m;
    for (int k = 0; k < LANES; k++) if (taking[k] && reference < 0) reference = k;
    for (int k = 0; k < LANES; k++) begin
      if (taking[k])
        placed[k] = taken[k].e - 16 * longint'($signed(taken[k].tick - taken[reference].tick));
    end
    startup_set = '0;
    for (int mask = 1; mask < 256; mask++) begin
      longint low = 0;
      longint high = 0;
      int size = 0;
      if ((8'(mask) & ~taking) != 0) continue;
      for (int k = 0; k < LANES; k++) begin
        if (!mask[k]) continue;
        if (size == 0 || placed[k] < low) low = placed[k];
        if (size == 0 || placed[k] > high) high = placed[k];
        size++;
      end
      if (high - low > 8) continue;
      if (size > best_size) begin
        best_size   = size;
        startup_set = 8'(mask);
      end else if (size == best_size) begin
        for (int k = 0; k < LANES; k++) begin
          if (mask[k] != startup_set[k]) begin
            if (mask[k]) startup_set = 8'(mask);
            break;
          end
        end
      end
    end
    read_point = -1;
    for (int k = 0; k < LANES; k++) begin
      if (startup_set[k] && (read_point < 0 || placed[k] > placed[read_point])) read_point = k;
    end
    e_read = taken[read_point].e;
    m = 0;
    while (e_read + 1 + 16 * m < first_good + COLLECT_END) m++;
    first_row0 = e_read + 1 + 16 * m + 2;
    first_tick = taken[read_point].tick + 16'(1 + m);
    note($sformatf(
         "aligner model: first good frame in cycle %0d, set %08b, read point lane %0d, tick %0d read first (row 0 in cycle %0d)",
         first_good,
         startup_set,
         read_point,
         first_tick,
         first_row0
         ));
  endfunction

  // joins and moves at a row 0, then the tick starts
  function void start_tick(longint cycle);
    row0 = cycle;
    enabled_now = enabled_next;
    for (int k = 0; k < LANES; k++) begin
      longint word0;
      int delay;
      if (!enabled_now[k]) begin
        lanes[k].in_sync = 0;
        continue;
      end
      // at a skip a lane without a word 0 in the join window leaves sync without a count
      if (move_next[k] && lanes[k].in_sync) begin
        word0 = lanes[k].newest_word0(cycle - 2);
        if (word0 >= 0 && lanes[k].cycle_of(word0) >= cycle - 10) lanes[k].position = word0;
        else lanes[k].in_sync = 0;
      end
      if (join_next[k] && !lanes[k].in_sync) begin
        word0 = lanes[k].newest_word0(cycle - 2);
        if (word0 >= 0 && lanes[k].cycle_of(word0) >= cycle - 10) begin
          lanes[k].in_sync = 1;
          lanes[k].position = word0;
          joins[k] = joins[k] + 1;
          delay = int'(cycle - lanes[k].cycle_of(word0) - 1);
          join_delays.push_back(delay);
          note(
              $sformatf(
              "aligner model: lane %0d joins at row 0 in cycle %0d, read delay %0d", k, cycle, delay
              ));
        end
      end
    end
    // a lane that is to join is due even when it finds no word 0 to join with
    due_start = '0;
    for (int k = 0; k < LANES; k++)
    due_start[k] = lanes[k].in_sync || join_next[k] && enabled_now[k];
    join_next = '0;
    move_next = '0;
    decided   = 0;
    for (int k = 0; k < LANES; k++) begin
      in_sync_start[k] = lanes[k].in_sync;
      if (lanes[k].in_sync) delays[k] = int'(cycle - lanes[k].cycle_of(lanes[k].position) - 1);
    end
    open_slot(cycle);
  endfunction

  // the slot of the tick is known from its row 0 on; it takes the stimulus that most lanes in sync
  // start to read
  function void open_slot(longint cycle);
    int tags[int];
    int tag = -1;
    int best = 0;
    for (int k = 0; k < LANES; k++) begin
      if (in_sync_start[k] && lanes[k].in_place(lanes[k].position, cycle)) begin
        int key = lanes[k].tag_of(lanes[k].position);
        tags[key] = tags.exists(key) ? tags[key] + 1 : 1;
      end
    end
    foreach (tags[key]) begin
      if (tags[key] > best) begin
        best = tags[key];
        tag  = key;
      end
    end
    current = null;
    if (tag >= 0 && planned.exists(tag)) current = planned[tag];
    if (current == null) current = new();
    foreach (planned[key]) begin
      if (key <= tag) begin
        if (key < tag) planned[key].dropped = 1;
        planned.delete(key);
      end
    end
    current.index = index++;
    current.tick = count_tick;
    current.t_cycle = cycle + 13;
    current.stretch = first_tick_read ? 0 : int'(cycle + 13 - t_previous - 16);
    current.stretched = next_stretched;
    current.moved = next_moved;
    current.dropped = 0;
    current.finished = 0;
    current.stimulus = tag;
    current.last_delivered = -1;
    model.add_slot(current);
  endfunction

  function void step_run(longint cycle);
    if (cycle == next_row0) start_tick(cycle);
    if (cycle >= row0 && cycle <= row0 + 15) present_row(cycle);
    if (cycle == row0 + 15) finish_tick(cycle);
  endfunction

  // the row read in this cycle, as the spy sources show it in the next; the words of a lane out of
  // sync or not in place are unknown
  function void present_row(longint cycle);
    int row = int'(cycle - row0);
    for (int k = 0; k < LANES; k++) begin
      longint seq = lanes[k].position + row;
      bit known = in_sync_start[k] && lanes[k].in_place(seq, cycle);
      model.spy.present(k, cycle + 1, known, known ? lanes[k].data_of(seq) : '0,
                        known ? lanes[k].sideband_of(seq) : '0, row == 0);
    end
  endfunction

  // row 15 is read: checks, verdicts, the slot, then the decision
  function void finish_tick(longint cycle);
    wv_slot slot;
    longint t_now = row0 + 13;
    bit [7:0] in_place = '0;
    bit [7:0] head_in_place = '1;
    bit [7:0] crc_good = '0;
    bit [7:0] rows_good = '0;
    bit [7:0] shows = '0;
    bit [15:0] shown[LANES];
    bit [15:0] tick;
    int lanes_in_sync = 0;
    bit adopted = 0;
    bit [7:0] slip = '0;

    // reads of the tick
    for (int k = 0; k < LANES; k++) begin
      wv_align_lane lane = lanes[k];
      bit all_in_place = 1;
      bit all_good = 1;
      bit head_good = 1;
      if (!in_sync_start[k]) continue;
      lanes_in_sync++;
      for (int row = 0; row < WORDS; row++) begin
        longint seq = lane.position + row;
        if (!lane.in_place(seq, row0 + row)) begin
          all_in_place = 0;
          if (row < WORDS - 1) head_in_place[k] = 0;
        end
        if (!lane.read_good(seq, row0 + row, row)) begin
          if (row < WORDS - 1) all_good = 0;
          if (row < 4) head_good = 0;
        end
      end
      in_place[k]  = all_in_place && lane.read_good(lane.position + 15, row0 + 15, 15);
      rows_good[k] = all_good;
      if (in_place[k]) crc_good[k] = lane.crc_ok(lane.position + 15);
      if (head_good) begin
        shows[k] = 1;
        for (int row = 0; row < 4; row++)
        shown[k][15-4*row-:4] = lane.sideband_of(lane.position + row);
      end
    end

    // tick number by strict majority
    tick = count_tick;
    for (int k = 0; k < LANES; k++) begin
      int agree = 0;
      if (!shows[k] || shown[k] == count_tick) continue;
      for (int m = 0; m < LANES; m++) if (shows[m] && shown[m] == shown[k]) agree++;
      if (2 * agree > lanes_in_sync) begin
        tick = shown[k];
        adopted = 1;
      end
    end
    if (adopted) adoptions++;

    slot = current;
    slot.finished = 1;
    slot.tick = tick;
    slot.towers = new();
    slot.towers.clear();
    slot.adopted = adopted;
    slot.out_of_sync = ~in_sync_start;
    slot.lane_fail = ~in_sync_start;
    slot.crc_event = '0;
    slot.framing_event = '0;
    slot.slip_event = '0;
    slot.skew_event = '0;
    slot.stretch_event = 0;
    slot.last_delivered = -1;
    slot.fastest_delay = -1;

    // verdicts by the table of the Running section
    for (int k = 0; k < LANES; k++) begin
      wv_align_lane lane = lanes[k];
      bit wrong_tick;
      bit wrong_id;
      slot.word0[k]  = -1;
      slot.word15[k] = -1;
      slot.delay[k]  = -1;
      if (!in_sync_start[k]) continue;
      if (lane.has_word(lane.position)) begin
        slot.word0[k] = lane.cycle_of(lane.position);
        slot.delay[k] = int'(row0 - slot.word0[k] - 1);
      end
      if (lane.in_place(lane.position + 15, row0 + 15))
        slot.word15[k] = lane.cycle_of(lane.position + 15);
      for (int row = 0; row < WORDS; row++) begin
        longint seq = lane.position + row;
        if (lane.in_place(seq, row0 + row)) begin
          bit [63:0] data = lane.data_of(seq);
          slot.towers.s[row][2*k]   = data[14:0];
          slot.towers.c[row][2*k]   = data[29:15];
          slot.towers.s[row][2*k+1] = data[44:30];
          slot.towers.c[row][2*k+1] = data[59:45];
        end
      end
      if (!in_place[k]) begin
        slot.lane_fail[k] = 1;
        slot.framing_event[k] = 1;
        slip[k] = 1;
        continue;
      end
      if (!crc_good[k]) begin
        slot.lane_fail[k] = 1;
        slot.crc_event[k] = 1;
        continue;
      end
      wrong_tick = 0;
      for (int row = 0; row < 4; row++)
      if (lane.sideband_of(lane.position + row) != tick[15-4*row-:4]) wrong_tick = 1;
      wrong_id = lane.sideband_of(lane.position + 4) != 4'(k);
      if (!rows_good[k]) begin
        slot.lane_fail[k] = 1;
        slot.framing_event[k] = 1;
        slip[k] = 1;
      end
      if (wrong_tick) begin
        slot.lane_fail[k] = 1;
        slip[k] = 1;
      end
      if (wrong_id) begin
        slot.lane_fail[k] = 1;
        slot.framing_event[k] = 1;
      end
    end
    slot.slip_event = slip;

    if (slot.lane_fail != slot.out_of_sync || slip != 0)
      note($sformatf(
           "aligner model: tick %0d (t %0d, stimulus %0d), lane fail %08b, slip %08b, crc %08b, framing %08b",
           tick,
           t_now,
           slot.stimulus,
           slot.lane_fail & ~slot.out_of_sync,
           slip,
           slot.crc_event,
           slot.framing_event
           ));
    for (int k = 0; k < LANES; k++) begin
      if (slip[k]) slips[k]++;
      if (!slot.lane_fail[k]) begin
        if (slot.word15[k] > slot.last_delivered) slot.last_delivered = slot.word15[k];
        if (slot.fastest_delay < 0 || slot.delay[k] < slot.fastest_delay)
          slot.fastest_delay = slot.delay[k];
      end
    end

    // in sync after the tick, before the decision
    for (int k = 0; k < LANES; k++) begin
      if (in_sync_start[k]) lanes[k].position += WORDS;
      if (slip[k]) lanes[k].in_sync = 0;
    end
    count_tick = tick + 16'd1;

    if (realign_pending) begin
      t_previous = t_now;
      first_tick_read = 0;
      note_due();
      go_idle(t_now + 3);
      return;
    end
    decide(slot, cycle, t_now, tick, slip, head_in_place);
    t_previous = t_now;
    first_tick_read = 0;
    note_due();
  endfunction

  // rule 3 looks back at the lanes due at the start of the two ticks read before the decision
  function void note_due();
    foreach (lanes[k]) lanes[k].due_before = {lanes[k].due_before[0], due_start[k]};
  endfunction

  // the decision of the Moves of the read point section, in the cycle of row 15
  function void decide(wv_slot slot, longint cycle, longint t_now, bit [15:0] tick, bit [7:0] slip,
                       bit [7:0] head_in_place);
    bit [7:0] stay;
    bit [7:0] held;
    bit [7:0] ready = '0;
    bit [7:0] early = '0;
    bit [7:0] late = '0;
    bit [7:0] accepted = '0;
    bit [7:0] waiting = '0;
    bit [7:0] refused = '0;
    int offset[LANES];
    int fill[LANES];
    longint t_before = first_tick_read ? t_now - 16 : t_previous;
    wv_good_frame_t good[LANES];
    int surplus = 1 << 30;
    int stretch = 0;

    enabled_next = enabled_in(cycle);
    decided = 1;
    // held lanes bound the decision, whether or not they slip at row 15
    held = in_sync_start & enabled_next & head_in_place;
    stay = held & ~slip;
    for (int k = 0; k < LANES; k++) begin
      if (!stay[k]) lanes[k].in_sync = 0;
      if (!enabled_now[k] || in_sync_start[k] || !enabled_next[k] || slot.adopted) continue;
      if (!lanes[k].ready(t_before, t_now, good[k])) continue;
      ready[k]  = 1;
      offset[k] = int'(good[k].e - t_now - 16 * longint'($signed(good[k].tick - tick)));
    end

    // ready lanes by the same rules whether or not a lane is held; without one only the early
    // lanes bound a lateness and no lane waits
    for (int k = 0; k < LANES; k++) begin
      if (!held[k]) continue;
      fill[k] = int'(lanes[k].arrived_by(t_now) - (lanes[k].position - 1));
      if (fill[k] - 1 < surplus) surplus = fill[k] - 1;
    end
    for (int k = 0; k < LANES; k++) begin
      if (!ready[k]) continue;
      if (offset[k] >= -8 && offset[k] <= 0) early[k] = 1;
      else if (offset[k] >= 1 && offset[k] <= 8) late[k] = 1;
    end
    for (int k = 0; k < LANES; k++) begin
      bit allowed = 1;
      if (!ready[k] || early[k]) continue;
      if (late[k]) begin
        for (int m = 0; m < LANES; m++) begin
          if (held[m] && fill[m] + offset[k] > 9) allowed = 0;
          if (early[m] && offset[k] - offset[m] > 8) allowed = 0;
        end
      end
      if (!late[k] || !allowed) refused[k] = 1;
      else if (held == 0 || due_start[k] || lanes[k].due_before != 0 || good[k].run >= 16) begin
        accepted[k] = 1;
        if (offset[k] > stretch) stretch = offset[k];
      end else waiting[k] = 1;
    end

    // with no lane held, more refused lanes than joining ones and lanes in sync at the start of the
    // tick send the aligner back to start-up without a count
    if (held == 0 && $countones(
            refused
        ) > $countones(
            early | accepted
        ) + $countones(
            in_sync_start & enabled_next
        )) begin
      surplus_count = 0;
      next_row0 = row0 + 16;
      next_count = tick + 16'd1;
      next_stretched = 0;
      next_moved = 0;
      restarts++;
      note($sformatf(
           "aligner model: tick %0d, no lane held, lanes %08b refused and %08b joining, idle from %0d",
           tick,
           refused,
           early | accepted,
           t_now + 3
           ));
      go_idle(t_now + 3);
      count_tick = next_count;
      return;
    end

    for (int k = 0; k < LANES; k++) begin
      if (refused[k]) begin
        slot.skew_event[k] = 1;
        refusals[k]++;
        note($sformatf("aligner model: lane %0d refused at tick %0d, offset %0d", k, tick, offset[k]
             ));
      end
      if (waiting[k]) begin
        waits[k]++;
        note($sformatf(
             "aligner model: lane %0d waits at tick %0d, offset %0d, run length %0d",
             k,
             tick,
             offset[k],
             good[k].run
             ));
      end
      if (accepted[k])
        note($sformatf(
             "aligner model: lane %0d accepted at tick %0d, offset %0d, run length %0d, due %0d and %02b before",
             k,
             tick,
             offset[k],
             good[k].run,
             due_start[k],
             lanes[k].due_before
             ));
    end

    // early lanes bound the surplus, waiting lanes do not
    for (int k = 0; k < LANES; k++) if (early[k] && -offset[k] < surplus) surplus = -offset[k];

    if (accepted != 0) begin
      surplus_count = 0;
      next_row0 = row0 + 16 + stretch;
      next_count = tick + 16'd1;
      join_next = accepted | early;
      next_stretched = 1;
      next_moved = 0;
      slot.stretch_event = 1;
      stretches++;
      stretch_sizes.push_back(stretch);
      note($sformatf(
           "aligner model: tick %0d, lanes %08b accepted, stretch by %0d", tick, accepted, stretch
           ));
    end else begin
      surplus_count = held != 0 && surplus >= 1 ? surplus_count + 1 : 0;
      if (surplus_count == 3) begin
        surplus_count = 0;
        next_row0 = row0 + 32 - surplus;
        next_count = tick + 16'd2;
        join_next = early;
        move_next = stay;
        next_stretched = 0;
        next_moved = 1;
        slot.stretch_event = 1;
        skips++;
        skip_sizes.push_back(surplus);
        note($sformatf("aligner model: tick %0d, skip with surplus %0d", tick, surplus));
      end else begin
        next_row0 = row0 + 16;
        next_count = tick + 16'd1;
        join_next = early;
        next_stretched = 0;
        next_moved = 0;
      end
    end
    count_tick = next_count;
  endfunction
endclass
