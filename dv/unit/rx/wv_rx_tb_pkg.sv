package wv_rx_tb_pkg;
  import wv_pkg::*;

  localparam int FIFO_DEPTH = 9;
  localparam int MAX_READ_DELAY = 9;
  localparam int KEEP_ARRIVALS = 160;
  localparam longint FRAME_CYCLES = 16;
  localparam int MAX_LATE = 8;
  localparam int KEEP_LANE_EVENTS = 8;
  localparam int SKIP_AFTER = 3;
  localparam int FULL_RUN = 16;

  // start-up: the first word 0 read is due at f + 24 or later; the model picks the set once
  // every frame ending by f + 15 has had its enable sampled
  localparam int FIRST_WORD0_AFTER = 24;
  localparam int CHOOSE_AFTER = 17;

  // event keys: lane * 4 + type, then the two aligner events
  localparam int EVENT_CRC = 0;
  localparam int EVENT_FRAMING = 1;
  localparam int EVENT_SLIP = 2;
  localparam int EVENT_SKEW = 3;
  localparam int EVENT_ADOPT = 32;
  localparam int EVENT_STRETCH = 33;
  localparam int NUM_EVENT_KEYS = 34;

  // frame_end and tick mark the word 15 of a frame as sent, for the tests
  typedef struct {
    bit                    valid;
    logic [DATA_W-1:0]     data;
    logic [SIDEBAND_W-1:0] sideband;
    bit                    frame_end;
    logic [TICK_W-1:0]     tick;
  } pin_t;

  typedef struct {
    longint     cycle;
    lane_word_t word;
    bit         crc_ok;
    bit         in_order;
  } arrival_t;

  // write-side history of a lane: good frame ends with their run length, and breaks
  typedef struct {
    longint            cycle;
    bit                good;
    logic [TICK_W-1:0] tick;
    int                run;
  } lane_event_t;

  typedef struct {
    longint            last_cycle;
    longint            first_seq;
    logic [TICK_W-1:0] tick;
    bit                good;
  } frame_seen_t;

  typedef struct {
    int     key;
    longint earliest;
    longint deadline;
    bit     optional;
  } expected_event_t;

  function automatic string event_name(int key);
    string names[4] = '{"CRC", "framing", "slip", "skew"};
    if (key == EVENT_ADOPT) return "adopt";
    if (key == EVENT_STRETCH) return "stretch";
    return $sformatf("lane %0d %s", key / 4, names[key%4]);
  endfunction

  function automatic logic [CRC_W-1:0] crc_block(logic [CRC_W-1:0] crc, logic [67:0] block);
    for (int b = 67; b >= 0; b--) begin
      logic feedback = crc[31] ^ block[b];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc = crc ^ 32'h04C1_1DB7;
    end
    return crc;
  endfunction

  function automatic logic [CRC_W-1:0] frame_crc(lane_word_t words[WORDS_PER_FRAME]);
    logic [CRC_W-1:0] crc = 32'hFFFF_FFFF;
    for (int w = 0; w < WORDS_PER_FRAME; w++)
      crc = crc_block(crc, {words[w].data, w < SB_CRC_FIRST ? words[w].sideband : 4'h0});
    return crc;
  endfunction

  function automatic logic [CRC_W-1:0] carried_crc(lane_word_t words[WORDS_PER_FRAME]);
    logic [CRC_W-1:0] crc;
    for (int w = 0; w < 8; w++) crc[31-4*w-:4] = words[SB_CRC_FIRST+w].sideband;
    return crc;
  endfunction

  function automatic logic [TICK_W-1:0] carried_tick(lane_word_t words[WORDS_PER_FRAME]);
    return {words[0].sideband, words[1].sideband, words[2].sideband, words[3].sideband};
  endfunction

  function automatic int signed16(logic [15:0] value);
    return int'(signed'(value));
  endfunction

  // changes to one frame of a lane, keyed by the frame's place in the stream
  typedef struct {
    int          idle_before;
    int          jump;
    logic [15:0] glitch;
    int          index_word;
    logic [3:0]  index_value;
    logic [3:0]  lane_id_xor;
    bit          crc_flip;
    int          gap_word;
    int          gap_length;
    int          drop_from;
    logic [3:0]  index_xor[WORDS_PER_FRAME];
    logic [3:0]  sideband_xor[WORDS_PER_FRAME];
  } frame_mods_t;

  function automatic frame_mods_t no_mods();
    frame_mods_t mods;
    mods.idle_before = 0;
    mods.jump = 0;
    mods.glitch = '0;
    mods.index_word = -1;
    mods.index_value = '0;
    mods.lane_id_xor = '0;
    mods.crc_flip = 1'b0;
    mods.gap_word = -1;
    mods.gap_length = 0;
    mods.drop_from = -1;
    foreach (mods.index_xor[w]) begin
      mods.index_xor[w] = '0;
      mods.sideband_xor[w] = '0;
    end
    return mods;
  endfunction

  // lane transmitter: full-rate frames with tick numbers, optional faults per frame
  class wv_rx_lane_tx;
    int lane;
    logic [TICK_W-1:0] next_tick;
    int frame_index;
    pin_t queue[$];
    bit dead;
    frame_mods_t mods[int];

    function new(int lane, logic [TICK_W-1:0] first_tick, int skew);
      this.lane = lane;
      next_tick = first_tick;
      frame_index = 0;
      dead = 1'b0;
      add_idle(skew);
    endfunction

    function automatic void add_idle(int cycles);
      pin_t pin;
      pin.valid = 1'b0;
      pin.frame_end = 1'b0;
      pin.tick = '0;
      repeat (cycles) begin
        pin.data = {$urandom, $urandom};
        pin.sideband = 4'($urandom);
        queue.push_back(pin);
      end
    endfunction

    function automatic void make_frame();
      frame_mods_t change;
      lane_word_t words[WORDS_PER_FRAME];
      logic [TICK_W-1:0] tick;
      logic [FLAGS_W-1:0] flags;
      logic [CRC_W-1:0] crc;
      change = mods.exists(frame_index) ? mods[frame_index] : no_mods();
      add_idle(change.idle_before);

      next_tick = next_tick + TICK_W'(change.jump);
      tick = next_tick ^ change.glitch;
      flags = FLAGS_W'($urandom);
      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        words[w].data = {4'(w), 28'($urandom), $urandom};
        if (w == change.index_word) words[w].data[63:60] = change.index_value;
        if (w < 4) words[w].sideband = tick[15-4*w-:4];
        else if (w == SB_LANE_ID) words[w].sideband = 4'(lane) ^ change.lane_id_xor;
        else if (w < SB_CRC_FIRST) words[w].sideband = flags[11-4*(w-5)-:4];
        else words[w].sideband = '0;
      end
      crc = frame_crc(words);
      for (int w = 0; w < 8; w++) words[SB_CRC_FIRST+w].sideband = crc[31-4*w-:4];
      if (change.crc_flip) begin
        int word = $urandom_range(15, 0);
        int bit_index = $urandom_range(59, 0);
        words[word].data[bit_index] = !words[word].data[bit_index];
      end
      // bit errors after the crc, on the line
      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        words[w].data[63:60] ^= change.index_xor[w];
        words[w].sideband ^= change.sideband_xor[w];
      end

      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        pin_t pin;
        if (w == change.gap_word) add_idle(change.gap_length);
        if (change.drop_from >= 0 && w >= change.drop_from) begin
          add_idle(1);
        end else begin
          pin.valid = 1'b1;
          pin.data = words[w].data;
          pin.sideband = words[w].sideband;
          pin.frame_end = w == WORDS_PER_FRAME - 1;
          pin.tick = next_tick;
          queue.push_back(pin);
        end
      end
      next_tick++;
      frame_index++;
    endfunction

    function automatic pin_t next_pin();
      pin_t pin;
      while (queue.size() < 8) make_frame();
      pin = queue.pop_front();
      if (dead || !pin.valid) begin
        pin.valid = 1'b0;
        pin.data = {$urandom, $urandom};
        pin.sideband = 4'($urandom);
      end
      return pin;
    endfunction
  endclass

  // reference model of the receiver, written from the interface specification
  class wv_rx_model;
    // write side
    arrival_t arrivals[NUM_LANES][$];
    longint base_seq[NUM_LANES];
    longint next_seq[NUM_LANES];
    int parse_count[NUM_LANES];
    bit zero_allowed[NUM_LANES];
    longint parse_w0_seq[NUM_LANES];
    lane_word_t parse_words[NUM_LANES][WORDS_PER_FRAME];
    frame_seen_t completed[NUM_LANES][$];
    frame_seen_t offered[NUM_LANES][$];
    logic [CRC_W-1:0] crc_run[NUM_LANES];
    int crc_position[NUM_LANES];
    logic [27:0] sideband_history[NUM_LANES];
    lane_event_t lane_history[NUM_LANES][$];
    int run_length[NUM_LANES];
    bit good_seen[NUM_LANES];
    longint good_cycle[NUM_LANES];
    logic [TICK_W-1:0] good_tick[NUM_LANES];

    // aligner
    align_state_e state;
    longint idle_since;
    longint c15_first;
    longint collect_at;
    longint choose_at;
    longint run_at;
    longint idle_at;
    longint r_first;
    longint r_cur;
    longint r_next;
    int row;
    int read_point;
    logic [TICK_W-1:0] next_tick;
    logic [TICK_W-1:0] tick_counted;
    logic [TICK_W-1:0] tick_final;
    bit adopted;
    bit stretched;
    bit stretched_next;
    bit moved;
    bit moved_next;
    bit skip_next;
    int skip_count;
    longint t_previous;
    bit pending_realign;
    logic [NUM_LANES-1:0] member_mask;
    logic [NUM_LANES-1:0] lane_en_before;
    logic [NUM_LANES-1:0] shown_in_sync;

    // lanes
    bit en_eff[NUM_LANES];
    bit en_next[NUM_LANES];
    bit in_sync[NUM_LANES];
    bit searching[NUM_LANES];
    bit slipped[NUM_LANES];
    bit join_next[NUM_LANES];
    bit due_join[NUM_LANES];
    bit reload_next[NUM_LANES];
    int late_by[NUM_LANES];
    int offset[NUM_LANES];
    bit ready[NUM_LANES];
    int ready_run[NUM_LANES];
    int delay[NUM_LANES];
    longint read_seq[NUM_LANES];

    // in sync at row 15 of the last two ticks read, newest in bit 0
    logic [1:0] sync_history[NUM_LANES];
    bit due_start[NUM_LANES];

    // current tick
    bit insync_start[NUM_LANES];
    bit read_ok[NUM_LANES][WORDS_PER_FRAME];
    bit read_present[NUM_LANES][WORDS_PER_FRAME];
    bit read_crc_ok[NUM_LANES];
    longint read_arrival[NUM_LANES][WORDS_PER_FRAME];
    lane_word_t read_word[NUM_LANES][WORDS_PER_FRAME];

    // expectations for the next cycle
    bit exp_row_valid;
    int exp_row;
    bit exp_known[NUM_LANES];
    lane_word_t exp_word[NUM_LANES];
    bit exp_rec_valid;
    tick_rec_t exp_rec;
    logic [NUM_LANES-1:0] exp_in_sync;
    expected_event_t events[$];
    int state_mask;

    // what happened, for the tests to confirm their intent
    int n_ticks;
    int n_adopt;
    int n_stretch;
    int n_move;
    int n_restart;
    int n_wait;
    int n_skew;
    int n_slip;
    int n_crc;
    int n_framing;
    int n_rejoin;
    int n_lane_fail;
    int n_starts;
    int rejoin_delays[$];
    int stretch_sizes[$];
    int move_sizes[$];
    int late_sizes[$];
    bit trace;

    function automatic void note(longint now, string text);
      if (trace) $display("model %0d: %s", now, text);
    endfunction

    function new();
      reset(0);
      clear_counts();
    endfunction

    function automatic void reset(longint now);
      for (int k = 0; k < NUM_LANES; k++) begin
        arrivals[k].delete();
        completed[k].delete();
        offered[k].delete();
        base_seq[k] = 0;
        next_seq[k] = 0;
        parse_count[k] = 0;
        zero_allowed[k] = 1'b1;
        delay[k] = 0;
        en_eff[k] = 1'b0;
        crc_run[k] = '0;
        crc_position[k] = 15;
        sideband_history[k] = '0;
        lane_history[k].delete();
        run_length[k] = 0;
        good_seen[k] = 1'b0;
        sync_history[k] = '0;
        due_start[k] = 1'b0;
      end
      lane_en_before = '0;
      events.delete();
      exp_row_valid = 1'b0;
      exp_rec_valid = 1'b0;
      to_idle(now);
      state_mask = 1;
    endfunction

    function automatic void clear_counts();
      n_ticks = 0;
      n_adopt = 0;
      n_stretch = 0;
      n_move = 0;
      n_restart = 0;
      n_wait = 0;
      n_skew = 0;
      n_slip = 0;
      n_crc = 0;
      n_framing = 0;
      n_rejoin = 0;
      n_lane_fail = 0;
      n_starts = 0;
      rejoin_delays.delete();
      stretch_sizes.delete();
      move_sizes.delete();
      late_sizes.delete();
    endfunction

    function automatic void expect_event(int key, longint earliest, longint deadline,
                                         bit optional = 0);
      expected_event_t item;
      item.key = key;
      item.earliest = earliest;
      item.deadline = deadline;
      item.optional = optional;
      events.push_back(item);
    endfunction

    function automatic int find_arrival(int lane, longint seq);
      longint index = seq - base_seq[lane];
      if (seq < 0 || index < 0 || index >= arrivals[lane].size()) return -1;
      return int'(index);
    endfunction

    // number of words a lane has received up to and including cycle c
    function automatic longint written_by(int lane, longint c);
      for (int i = arrivals[lane].size() - 1; i >= 0; i--) begin
        if (arrivals[lane][i].cycle <= c) return base_seq[lane] + i + 1;
      end
      return base_seq[lane];
    endfunction

    // the deskew FIFO of a lane in cycle c holds its last nine words up to cycle c - 2
    function automatic bit fifo_holds(int lane, longint seq, longint c);
      longint written = written_by(lane, c - 2);
      return seq >= 0 && seq < written && seq >= written - FIFO_DEPTH;
    endfunction

    function automatic void newest_word0(int lane, longint c, output longint seq,
                                         output longint arrival);
      seq = -1;
      arrival = -1;
      for (int i = arrivals[lane].size() - 1; i >= 0; i--) begin
        if (arrivals[lane][i].cycle <= c && arrivals[lane][i].word.data[63:60] == 4'd0
            && arrivals[lane][i].in_order) begin
          seq = base_seq[lane] + i;
          arrival = arrivals[lane][i].cycle;
          return;
        end
      end
    endfunction

    function automatic void to_idle(longint now);
      state = ALIGN_IDLE;
      idle_since = now;
      c15_first = -1;
      collect_at = -1;
      choose_at = -1;
      run_at = -1;
      idle_at = -1;
      r_cur = -1;
      r_next = -1;
      row = -1;
      read_point = -1;
      pending_realign = 1'b0;
      stretched_next = 1'b0;
      moved_next = 1'b0;
      skip_next = 1'b0;
      skip_count = 0;
      t_previous = -1;
      member_mask = '0;
      shown_in_sync = '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        in_sync[k] = 1'b0;
        insync_start[k] = 1'b0;
        searching[k] = 1'b0;
        slipped[k] = 1'b0;
        join_next[k] = 1'b0;
        due_join[k] = 1'b0;
        reload_next[k] = 1'b0;
        late_by[k] = 0;
        ready[k] = 1'b0;
      end
    endfunction

    function automatic void join_lane(int lane, longint now, longint seq);
      int index = find_arrival(lane, seq);
      in_sync[lane] = 1'b1;
      read_seq[lane] = seq;
      delay[lane] = index >= 0 ? int'(now - arrivals[lane][index].cycle - 1) : 0;
      shown_in_sync[lane] = 1'b1;
      n_rejoin++;
      rejoin_delays.push_back(delay[lane]);
      note(now, $sformatf("lane %0d joins with read delay %0d", lane, delay[lane]));
    endfunction

    // start-up: the largest set of lanes that agree pairwise, and the first tick to read
    function automatic void choose(longint now);
      bit taking[NUM_LANES];
      frame_seen_t frame[NUM_LANES];
      longint placed[NUM_LANES];
      int reference = -1;
      int best_mask = 0;
      int best_size = 0;
      int m;
      for (int k = 0; k < NUM_LANES; k++) begin
        taking[k] = 1'b0;
        foreach (offered[k][i]) begin
          if (offered[k][i].last_cycle >= c15_first
              && offered[k][i].last_cycle <= c15_first + FRAME_CYCLES - 1) begin
            taking[k] = 1'b1;
            frame[k]  = offered[k][i];
          end
        end
        if (taking[k] && reference < 0) reference = k;
      end
      if (reference < 0) begin
        note(now, "no lane takes part");
        to_idle(now);
        return;
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (taking[k])
          placed[k] = frame[k].last_cycle - FRAME_CYCLES * signed16(
              frame[k].tick - frame[reference].tick
          );
      end

      for (int mask = 1; mask < (1 << NUM_LANES); mask++) begin
        longint low = 0;
        longint high = 0;
        bit first = 1'b1;
        bit fits = 1'b1;
        int size = 0;
        for (int k = 0; k < NUM_LANES; k++) begin
          if (!mask[k]) continue;
          if (!taking[k]) begin
            fits = 1'b0;
            break;
          end
          if (first || placed[k] < low) low = placed[k];
          if (first || placed[k] > high) high = placed[k];
          first = 1'b0;
          size++;
        end
        if (!fits || high - low > 8) continue;
        if (size > best_size) begin
          best_size = size;
          best_mask = mask;
        end else if (size == best_size) begin
          for (int k = 0; k < NUM_LANES; k++) begin
            if (mask[k] != best_mask[k]) begin
              if (mask[k]) best_mask = mask;
              break;
            end
          end
        end
      end
      read_point = -1;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (best_mask[k] && (read_point < 0 || placed[k] > placed[read_point])) read_point = k;
      end

      m = 0;
      while (frame[read_point].last_cycle + 1 + FRAME_CYCLES * m < c15_first + FIRST_WORD0_AFTER)
      m++;
      r_first = frame[read_point].last_cycle + 1 + FRAME_CYCLES * m + 2;
      next_tick = frame[read_point].tick + TICK_W'(1 + m);
      member_mask = best_mask[NUM_LANES-1:0];
      run_at = r_first;
      r_next = r_first;
      r_cur = -1;
      note(now, $sformatf(
           "set %b read point %0d first tick %0d row 0 in %0d",
           member_mask,
           read_point,
           next_tick,
           r_first
           ));
    endfunction

    function automatic void start_tick(longint now);
      for (int k = 0; k < NUM_LANES; k++) begin
        insync_start[k] = in_sync[k] && en_eff[k];
        due_start[k] = insync_start[k] || due_join[k];
        searching[k] = en_eff[k] && !insync_start[k];
        slipped[k] = 1'b0;
        join_next[k] = 1'b0;
        reload_next[k] = 1'b0;
        ready[k] = 1'b0;
        late_by[k] = 0;
      end
      t_previous = r_cur >= 0 ? r_cur + 13 : now + 13 - FRAME_CYCLES;
      r_cur = now;
      row = 0;
      tick_counted = next_tick;
      tick_final = next_tick;
      adopted = 1'b0;
      note(now, $sformatf("tick %0d starts%s%s", next_tick, stretched ? " after a stretch" : "",
                          moved ? " after a skip" : ""));
    endfunction

    // the first row 0: members of the set enabled in the cycle before join with their newest word 0
    function automatic void first_boundary(longint now);
      n_starts++;
      stretched = 1'b0;
      moved = 1'b0;
      for (int k = 0; k < NUM_LANES; k++) begin
        longint seq;
        longint arrival;
        en_eff[k]  = lane_en_before[k];
        in_sync[k] = 1'b0;
        sync_history[k] = '0;
        due_join[k] = member_mask[k] && en_eff[k];
        if (member_mask[k] && en_eff[k]) begin
          newest_word0(k, now - 2, seq, arrival);
          if (seq >= 0 && arrival >= now - 10) join_lane(k, now, seq);
        end
      end
      start_tick(now);
    endfunction

    function automatic void boundary(longint now);
      stretched = stretched_next;
      moved = moved_next;
      stretched_next = 1'b0;
      moved_next = 1'b0;
      skip_next = 1'b0;
      for (int k = 0; k < NUM_LANES; k++) begin
        longint seq;
        longint arrival;
        en_eff[k] = en_next[k];
        due_join[k] = join_next[k];
        if (!en_eff[k]) begin
          in_sync[k] = 1'b0;
          continue;
        end
        if (in_sync[k] && reload_next[k]) begin
          newest_word0(k, now - 2, seq, arrival);
          if (seq >= 0 && arrival >= now - 10) begin
            read_seq[k] = seq;
            delay[k] = int'(now - arrival - 1);
            note(now, $sformatf("lane %0d moves to read delay %0d", k, delay[k]));
          end else begin
            in_sync[k] = 1'b0;
            shown_in_sync[k] = 1'b0;
            note(now, $sformatf("lane %0d has no word 0 to move to and leaves sync", k));
          end
          continue;
        end
        if (in_sync[k]) begin
          int index = find_arrival(k, read_seq[k]);
          if (index >= 0 && arrivals[k][index].cycle <= now - 2)
            delay[k] = int'(now - arrivals[k][index].cycle - 1);
          continue;
        end
        if (!join_next[k]) continue;
        newest_word0(k, now - 2, seq, arrival);
        if (seq >= 0 && arrival >= now - 10) join_lane(k, now, seq);
        else note(now, $sformatf("lane %0d has no word 0 to join on", k));
      end
      start_tick(now);
    endfunction

    function automatic void majority();
      int in_sync_count = 0;
      int votes[logic [TICK_W-1:0]];
      for (int k = 0; k < NUM_LANES; k++) begin
        lane_word_t head[WORDS_PER_FRAME];
        bit ok = insync_start[k];
        if (!insync_start[k]) continue;
        in_sync_count++;
        for (int w = 0; w < 4; w++) begin
          ok &= read_ok[k][w];
          head[w] = read_word[k][w];
        end
        if (ok) begin
          logic [TICK_W-1:0] shown = carried_tick(head);
          if (votes.exists(shown)) votes[shown]++;
          else votes[shown] = 1;
        end
      end
      foreach (votes[shown]) begin
        if (2 * votes[shown] > in_sync_count && shown != tick_counted) begin
          adopted = 1'b1;
          tick_final = shown;
          n_adopt++;
          note(r_cur + 3, $sformatf("adopts tick %0d", shown));
          expect_event(EVENT_ADOPT, r_cur + 1, r_cur + 17);
        end
      end
      next_tick = tick_final + 1'b1;
    endfunction

    // the newest write-side event of a lane up to a cycle
    function automatic bit newest_event(int lane, longint c, output lane_event_t item);
      for (int i = lane_history[lane].size() - 1; i >= 0; i--) begin
        if (lane_history[lane][i].cycle <= c) begin
          item = lane_history[lane][i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // the decision of the tick, made while row 15 is read
    function automatic void decide(longint now);
      longint t_now = r_cur + 13;
      bit held[NUM_LANES];
      int fill[NUM_LANES];
      int frame_end[NUM_LANES];
      bit early[NUM_LANES];
      bit late[NUM_LANES];
      bit far[NUM_LANES];
      bit refused[NUM_LANES];
      bit waiting[NUM_LANES];
      bit accepted[NUM_LANES];
      bit any_held = 1'b0;
      int refused_count = 0;
      int joining_count = 0;
      int stretch = 0;
      int surplus = MAX_READ_DELAY;

      // held and ready lanes
      for (int k = 0; k < NUM_LANES; k++) begin
        lane_event_t item;
        held[k] = insync_start[k] && en_next[k];
        for (int w = 0; w < WORDS_PER_FRAME - 1; w++) held[k] &= read_present[k][w];
        any_held |= held[k];
        if (held[k]) fill[k] = int'(written_by(k, t_now) - (read_seq[k] - 1));
        ready[k] = 1'b0;
        early[k] = 1'b0;
        late[k] = 1'b0;
        far[k] = 1'b0;
        if (!searching[k] || !en_next[k] || adopted) continue;
        if (!newest_event(k, t_now - 2, item)) continue;
        if (!item.good || item.cycle < t_previous - 1) continue;
        ready[k] = 1'b1;
        ready_run[k] = item.run;
        frame_end[k] = int'(item.cycle - t_now);
        offset[k] = frame_end[k] - 16 * signed16(item.tick - tick_final);
        early[k] = offset[k] >= -MAX_LATE && offset[k] <= 0;
        late[k] = offset[k] >= 1 && offset[k] <= MAX_LATE;
        far[k] = !early[k] && !late[k];
        note(now, $sformatf("lane %0d ready, offset %0d, run length %0d", k, offset[k], item.run));
      end

      // verdicts, bounded by the held lanes when there are any
      for (int k = 0; k < NUM_LANES; k++) begin
        bit allowed = 1'b1;
        refused[k]  = 1'b0;
        waiting[k]  = 1'b0;
        accepted[k] = 1'b0;
        if (!ready[k]) continue;
        if (late[k]) begin
          late_sizes.push_back(offset[k]);
          for (int j = 0; j < NUM_LANES; j++) begin
            if (held[j] && fill[j] + offset[k] > MAX_READ_DELAY) allowed = 1'b0;
            if (ready[j] && early[j] && offset[k] - offset[j] > MAX_LATE) allowed = 1'b0;
          end
        end
        if (far[k] || (late[k] && !allowed)) refused[k] = 1'b1;
        else if (late[k] && (!any_held || due_start[k] || sync_history[k] != '0 ||
                              ready_run[k] == FULL_RUN))
          accepted[k] = 1'b1;
        else if (late[k]) waiting[k] = 1'b1;
        if (refused[k]) refused_count++;
        else if (early[k] || accepted[k]) joining_count++;
      end
      for (int k = 0; k < NUM_LANES; k++) if (insync_start[k] && en_next[k]) joining_count++;

      // with no lane held, more refused lanes than joining ones and lanes in sync at the start of
      // the tick send the aligner to idle
      if (!any_held && refused_count > joining_count) begin
        skip_count = 0;
        idle_at = r_cur + FRAME_CYCLES;
        r_next = -1;
        n_restart++;
        note(now, $sformatf("no lane held and a lane not taken, back to start-up, idle from %0d",
                            idle_at));
        return;
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (refused[k]) begin
          n_skew++;
          expect_event(k * 4 + EVENT_SKEW, r_cur + 1, r_cur + 17);
          note(now, $sformatf("lane %0d refused at offset %0d", k, offset[k]));
        end else if (waiting[k]) begin
          n_wait++;
          note(now, $sformatf("lane %0d late by %0d waits", k, offset[k]));
        end else if (accepted[k]) begin
          join_next[k] = 1'b1;
          late_by[k] = offset[k];
          if (offset[k] > stretch) stretch = offset[k];
          note(now, $sformatf("lane %0d late by %0d accepted", k, offset[k]));
        end else if (ready[k] && early[k]) begin
          join_next[k] = 1'b1;
        end
      end

      // stretch, skip or the next tick in turn
      if (stretch > 0) begin
        skip_count = 0;
        r_next = r_cur + FRAME_CYCLES + stretch;
        stretched_next = 1'b1;
        n_stretch++;
        stretch_sizes.push_back(stretch);
        expect_event(EVENT_STRETCH, r_cur + 1, r_next + 16);
        note(now, $sformatf("stretch by %0d, next row 0 in %0d", stretch, r_next));
        return;
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (held[k] && fill[k] - 1 < surplus) surplus = fill[k] - 1;
        if (ready[k] && early[k] && -offset[k] < surplus) surplus = -offset[k];
      end
      skip_count = any_held && surplus >= 1 ? skip_count + 1 : 0;
      if (skip_count >= SKIP_AFTER) begin
        skip_count = 0;
        r_next = r_cur + 2 * FRAME_CYCLES - surplus;
        moved_next = 1'b1;
        skip_next = 1'b1;
        next_tick = tick_final + TICK_W'(2);
        for (int k = 0; k < NUM_LANES; k++) reload_next[k] = held[k] && !slipped[k];
        n_move++;
        move_sizes.push_back(surplus);
        expect_event(EVENT_STRETCH, r_cur + 1, r_next + 16);
        note(now, $sformatf("skip, surplus %0d, next row 0 in %0d", surplus, r_next));
      end else begin
        r_next = r_cur + FRAME_CYCLES;
      end
    endfunction

    function automatic void finish_tick(longint now, logic [NUM_LANES-1:0] lane_en);
      logic [NUM_LANES-1:0] lane_fail;
      logic [NUM_LANES-1:0] out_of_sync;
      for (int k = 0; k < NUM_LANES; k++) begin
        lane_word_t frame[WORDS_PER_FRAME];
        bit in_place = 1'b1;
        bit index_bad = 1'b0;
        bit crc_ok;
        bit id_fail;
        bit tick_fail;
        bit slip;
        bit framing;
        out_of_sync[k] = !insync_start[k];
        lane_fail[k]   = 1'b1;
        if (!insync_start[k]) continue;
        for (int w = 0; w < WORDS_PER_FRAME; w++) begin
          in_place &= read_present[k][w];
          if (w < WORDS_PER_FRAME - 1) index_bad |= read_present[k][w] && !read_ok[k][w];
          frame[w] = read_word[k][w];
        end
        in_place &= read_ok[k][WORDS_PER_FRAME-1];
        crc_ok = in_place && read_crc_ok[k];
        id_fail = frame[SB_LANE_ID].sideband != 4'(k);
        tick_fail = carried_tick(frame) != tick_final;
        slip = !in_place || (crc_ok && (index_bad || tick_fail));
        framing = !in_place || (crc_ok && (index_bad || id_fail));
        lane_fail[k] = !in_place || !crc_ok || index_bad || id_fail || tick_fail;
        if (framing) begin
          n_framing++;
          expect_event(k * 4 + EVENT_FRAMING, r_cur + 1, r_cur + 17);
        end
        if (in_place && !crc_ok) begin
          n_crc++;
          expect_event(k * 4 + EVENT_CRC, r_cur + 1, r_cur + 17);
        end
        if (lane_fail[k])
          note(now, $sformatf(
               "lane %0d fails: in place %b crc %b index %b lane id %b tick %b",
               k,
               in_place,
               crc_ok,
               index_bad,
               id_fail,
               tick_fail
               ));
        if (slip) begin
          n_slip++;
          slipped[k] = 1'b1;
          in_sync[k] = 1'b0;
          expect_event(k * 4 + EVENT_SLIP, r_cur + 1, r_cur + 17);
        end
      end
      for (int k = 0; k < NUM_LANES; k++) if (lane_fail[k]) n_lane_fail++;
      exp_rec_valid = 1'b1;
      exp_rec = '0;
      exp_rec.tick = tick_final;
      exp_rec.lane_fail = lane_fail;
      exp_rec.out_of_sync = out_of_sync;
      exp_rec.adopted = adopted;
      exp_rec.stretched = stretched;
      exp_rec.moved = moved;
      n_ticks++;
      row = -1;

      for (int k = 0; k < NUM_LANES; k++) begin
        en_next[k] = lane_en[k];
        if (!en_next[k]) in_sync[k] = 1'b0;
        if (slipped[k] || !en_next[k]) shown_in_sync[k] = 1'b0;
      end
      if (pending_realign) begin
        idle_at = r_cur + FRAME_CYCLES;
        r_next  = -1;
        note(now, $sformatf("realign, idle from %0d", idle_at));
      end else begin
        decide(now);
      end
      for (int k = 0; k < NUM_LANES; k++) sync_history[k] = {sync_history[k][0], due_start[k]};
    endfunction

    function automatic void read_row(longint now, logic [NUM_LANES-1:0] lane_en);
      exp_row_valid = 1'b1;
      exp_row = row;
      for (int k = 0; k < NUM_LANES; k++) begin
        read_ok[k][row] = 1'b0;
        read_present[k][row] = 1'b0;
        exp_known[k] = 1'b0;
        if (!insync_start[k]) continue;
        begin
          int index = find_arrival(k, read_seq[k]);
          if (index >= 0 && fifo_holds(k, read_seq[k], now)) begin
            arrival_t item = arrivals[k][index];
            read_present[k][row] = 1'b1;
            read_arrival[k][row] = item.cycle;
            read_word[k][row] = item.word;
            read_ok[k][row] = item.word.data[63:60] == 4'(row);
            if (row == WORDS_PER_FRAME - 1) read_crc_ok[k] = item.crc_ok;
          end
          read_seq[k]++;
        end
        exp_known[k] = read_ok[k][row];
        exp_word[k]  = read_word[k][row];
      end
      if (row == 3) majority();
      if (row == WORDS_PER_FRAME - 1) finish_tick(now, lane_en);
      else row++;
    endfunction

    function automatic void lane_event(int lane, longint now, bit good, logic [TICK_W-1:0] tick);
      lane_event_t item;
      if (!good) begin
        run_length[lane] = 0;
      end else begin
        if (good_seen[lane] && now == good_cycle[lane] + FRAME_CYCLES
            && tick == good_tick[lane] + 1'b1)
          run_length[lane] = run_length[lane] < FULL_RUN ? run_length[lane] + 1 : FULL_RUN;
        else run_length[lane] = 1;
        good_seen[lane]  = 1'b1;
        good_cycle[lane] = now;
        good_tick[lane]  = tick;
      end
      item.cycle = now;
      item.good = good;
      item.tick = tick;
      item.run = run_length[lane];
      lane_history[lane].push_back(item);
      if (lane_history[lane].size() > KEEP_LANE_EVENTS) void'(lane_history[lane].pop_front());
    endfunction

    function automatic void take_word(longint now, int lane, lane_word_t word);
      arrival_t item;
      int index = word.data[63:60];
      longint seq = next_seq[lane];
      bit in_order;
      logic [CRC_W-1:0] crc_base;
      logic [CRC_W-1:0] crc_next;

      // write-side crc, restarted by every word 0; the nibble enters by place after that word 0
      crc_position[lane] = index == 0 ? 0 : (crc_position[lane] < 15 ? crc_position[lane] + 1 : 15);
      crc_base = index == 0 ? 32'hFFFF_FFFF : crc_run[lane];
      crc_next = crc_block(crc_base, {
        word.data, crc_position[lane] < SB_CRC_FIRST ? word.sideband : 4'h0
      });
      item.crc_ok = crc_next == {sideband_history[lane], word.sideband};
      crc_run[lane] = crc_next;
      sideband_history[lane] = {sideband_history[lane][23:0], word.sideband};

      // a word 0 is in order after a word 15, a break or reset
      in_order = (index == 0 && zero_allowed[lane])
          || (index != 0 && parse_count[lane] > 0 && index == parse_count[lane]);
      zero_allowed[lane] = !in_order || index == WORDS_PER_FRAME - 1;
      item.cycle = now;
      item.word  = word;
      item.in_order = in_order;
      arrivals[lane].push_back(item);
      next_seq[lane]++;
      if (arrivals[lane].size() > KEEP_ARRIVALS) begin
        void'(arrivals[lane].pop_front());
        base_seq[lane]++;
      end

      if (!in_order) lane_event(lane, now, 1'b0, '0);
      if (index == 0) begin
        parse_count[lane] = 1;
        parse_w0_seq[lane] = seq;
        parse_words[lane][0] = word;
      end else if (parse_count[lane] > 0 && index == parse_count[lane]) begin
        parse_words[lane][index] = word;
        parse_count[lane]++;
      end else begin
        parse_count[lane] = 0;
      end
      if (parse_count[lane] == WORDS_PER_FRAME) begin
        frame_seen_t frame;
        parse_count[lane] = 0;
        frame.last_cycle = now;
        frame.first_seq = parse_w0_seq[lane];
        frame.tick = carried_tick(parse_words[lane]);
        frame.good = item.crc_ok && parse_words[lane][SB_LANE_ID].sideband == 4'(lane);
        completed[lane].push_back(frame);
        lane_event(lane, now, frame.good, frame.tick);
      end
    endfunction

    function automatic void step(longint now, pin_t pins[NUM_LANES], logic [NUM_LANES-1:0] lane_en,
                                 bit realign);
      bit reading;
      exp_row_valid = 1'b0;
      exp_rec_valid = 1'b0;
      for (int k = 0; k < NUM_LANES; k++) exp_known[k] = 1'b0;

      // scheduled state changes
      if (idle_at == now) begin
        note(now, "idle");
        to_idle(now);
      end
      if (collect_at == now) state = ALIGN_COLLECT;
      if (run_at == now) state = ALIGN_RUN;

      for (int k = 0; k < NUM_LANES; k++) begin
        if (pins[k].valid) begin
          lane_word_t word;
          word.data = pins[k].data;
          word.sideband = pins[k].sideband;
          take_word(now, k, word);
        end
      end

      // good frames two cycles old, on lanes enabled now
      for (int k = 0; k < NUM_LANES; k++) begin
        while (completed[k].size() > 0 && completed[k][0].last_cycle <= now - 2) begin
          frame_seen_t frame = completed[k].pop_front();
          if (frame.last_cycle == now - 2 && frame.good && lane_en[k]
              && frame.last_cycle >= idle_since - 2) begin
            offered[k].push_back(frame);
            if (state == ALIGN_IDLE && collect_at < 0 && idle_at < 0) begin
              c15_first  = frame.last_cycle;
              collect_at = now + 1;
              choose_at  = c15_first + CHOOSE_AFTER;
              note(now, $sformatf("first good frame on lane %0d ends in %0d", k, c15_first));
            end
          end
        end
        while (offered[k].size() > 4) void'(offered[k].pop_front());
      end

      // a realign lets a tick in progress complete, otherwise the aligner is idle next cycle
      reading = state == ALIGN_RUN && (row >= 0 || now == r_next);
      if (realign) begin
        if (reading) pending_realign = 1'b1;
        else idle_at = now + 1;
        note(now, $sformatf("realign%s", reading ? " during a tick" : ""));
      end

      if (now == choose_at && collect_at >= 0 && idle_at < 0) choose(now);
      if (state == ALIGN_RUN && now == r_next) begin
        if (r_cur < 0) first_boundary(now);
        else boundary(now);
      end
      if (state == ALIGN_RUN && row >= 0) read_row(now, lane_en);
      lane_en_before = lane_en;

      exp_in_sync = idle_at == now + 1 ? '0 : shown_in_sync;
      if (idle_at == now + 1) state_mask = 1 << ALIGN_IDLE;
      else if (run_at == now + 1) state_mask = 1 << ALIGN_RUN;
      else if (collect_at == now + 1) state_mask = 1 << ALIGN_COLLECT;
      else state_mask = 1 << state;
    endfunction
  endclass

endpackage
