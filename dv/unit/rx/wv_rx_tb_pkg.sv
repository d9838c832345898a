package wv_rx_tb_pkg;
  import wv_pkg::*;

  localparam int MAX_READ_DELAY = 9;
  localparam int KEEP_ARRIVALS = 160;
  localparam longint FRAME_CYCLES = 16;

  // event keys: lane * 4 + type, then the two aligner events
  localparam int EVENT_CRC = 0;
  localparam int EVENT_FRAMING = 1;
  localparam int EVENT_SLIP = 2;
  localparam int EVENT_SKEW = 3;
  localparam int EVENT_ADOPT = 32;
  localparam int EVENT_STRETCH = 33;
  localparam int NUM_EVENT_KEYS = 34;

  typedef struct {
    bit                    valid;
    logic [DATA_W-1:0]     data;
    logic [SIDEBAND_W-1:0] sideband;
  } pin_t;

  typedef struct {
    longint     cycle;
    lane_word_t word;
  } arrival_t;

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

  function automatic logic [CRC_W-1:0] frame_crc(lane_word_t words[WORDS_PER_FRAME]);
    logic [CRC_W-1:0] crc = 32'hFFFF_FFFF;
    for (int w = 0; w < WORDS_PER_FRAME; w++) begin
      logic [67:0] block;
      block = {words[w].data, w < SB_CRC_FIRST ? words[w].sideband : 4'h0};
      for (int b = 67; b >= 0; b--) begin
        logic feedback = crc[31] ^ block[b];
        crc = {crc[30:0], 1'b0};
        if (feedback) crc = crc ^ 32'h04C1_1DB7;
      end
    end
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

      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        pin_t pin;
        if (w == change.gap_word) add_idle(change.gap_length);
        if (change.drop_from >= 0 && w >= change.drop_from) begin
          add_idle(1);
        end else begin
          pin.valid = 1'b1;
          pin.data = words[w].data;
          pin.sideband = words[w].sideband;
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
    longint parse_w0_seq[NUM_LANES];
    longint parse_w0_cycle[NUM_LANES];
    lane_word_t parse_words[NUM_LANES][WORDS_PER_FRAME];
    bit latest_valid[NUM_LANES];
    bit latest_good[NUM_LANES];
    logic [TICK_W-1:0] latest_tick[NUM_LANES];
    longint latest_w0_cycle[NUM_LANES];
    longint latest_w0_seq[NUM_LANES];
    longint latest_c15[NUM_LANES];
    longint w0_cycle[NUM_LANES];
    longint w0_seq[NUM_LANES];
    longint w0_used_seq[NUM_LANES];

    // aligner
    align_state_e state;
    longint idle_since;
    longint c15_first;
    longint collect_end;
    longint r_first;
    longint r_cur;
    longint r_next;
    int row;
    logic [TICK_W-1:0] next_tick;
    logic [TICK_W-1:0] tick_counted;
    logic [TICK_W-1:0] tick_final;
    bit adopted;
    bit stretched;
    bit stretched_next;
    bit pending_realign;

    // lanes
    bit en_eff[NUM_LANES];
    bit in_sync[NUM_LANES];
    int delay[NUM_LANES];
    longint read_seq[NUM_LANES];
    longint eligible_after[NUM_LANES];
    bit pending_oos[NUM_LANES];
    longint rejoin_at[NUM_LANES];
    longint rejoin_seq[NUM_LANES];
    int rejoin_delay[NUM_LANES];
    bit late_pending[NUM_LANES];
    bit late_wait[NUM_LANES];
    int late_d[NUM_LANES];
    longint late_seq[NUM_LANES];
    longint late_x[NUM_LANES];
    longint late_boundary[NUM_LANES];
    longint late_previous[NUM_LANES];

    // current tick
    bit insync_start[NUM_LANES];
    bit read_ok[NUM_LANES][WORDS_PER_FRAME];
    bit read_present[NUM_LANES][WORDS_PER_FRAME];
    longint read_arrival[NUM_LANES][WORDS_PER_FRAME];
    lane_word_t read_word[NUM_LANES][WORDS_PER_FRAME];

    // expectations for the next cycle
    bit exp_row_valid;
    int exp_row;
    bit exp_known[NUM_LANES];
    lane_word_t exp_word[NUM_LANES];
    bit exp_rec_valid;
    tick_rec_t exp_rec;
    expected_event_t events[$];
    longint insync_check_cycle;
    logic [NUM_LANES-1:0] insync_check_value;
    int state_mask;

    // what happened, for the tests to confirm their intent
    int n_ticks;
    int n_adopt;
    int n_stretch;
    int n_skew;
    int n_slip;
    int n_crc;
    int n_framing;
    int n_rejoin;
    int n_lane_fail;
    int n_starts;
    int rejoin_delays[$];
    int stretch_sizes[$];
    bit trace;

    function automatic void note(longint now, string text);
      if (trace) $display("model %0d: %s", now, text);
    endfunction

    function new();
      reset(0);
    endfunction

    function automatic void reset(longint now);
      for (int k = 0; k < NUM_LANES; k++) begin
        arrivals[k].delete();
        base_seq[k] = 0;
        next_seq[k] = 0;
        parse_count[k] = 0;
        latest_valid[k] = 1'b0;
        w0_cycle[k] = -1000;
        w0_seq[k] = -1;
        w0_used_seq[k] = -1;
        en_eff[k] = 1'b0;
        in_sync[k] = 1'b0;
        pending_oos[k] = 1'b0;
        rejoin_at[k] = -1;
        late_pending[k] = 1'b0;
        late_wait[k] = 1'b0;
        insync_start[k] = 1'b0;
        delay[k] = 0;
      end
      state = ALIGN_IDLE;
      idle_since = now;
      r_cur = -1;
      r_next = -1;
      row = -1;
      stretched_next = 1'b0;
      pending_realign = 1'b0;
      exp_row_valid = 1'b0;
      exp_rec_valid = 1'b0;
      events.delete();
      insync_check_cycle = -1;
      state_mask = 1;
    endfunction

    function automatic void clear_counts();
      n_ticks = 0;
      n_adopt = 0;
      n_stretch = 0;
      n_skew = 0;
      n_slip = 0;
      n_crc = 0;
      n_framing = 0;
      n_rejoin = 0;
      n_lane_fail = 0;
      n_starts = 0;
      rejoin_delays.delete();
      stretch_sizes.delete();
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

    // a lane may rejoin when enabled, out of sync and not already placed
    function automatic bit may_rejoin(int lane);
      return en_eff[lane] && (!in_sync[lane] || pending_oos[lane]) && rejoin_at[lane] < 0
          && !late_pending[lane] && !late_wait[lane] && state == ALIGN_RUN;
    endfunction

    function automatic void schedule_rejoin(int lane, longint boundary, longint seq,
                                            int read_delay);
      note(boundary, $sformatf("lane %0d placed to rejoin here with delay %0d", lane, read_delay));
      rejoin_at[lane] = boundary;
      rejoin_seq[lane] = seq;
      rejoin_delay[lane] = read_delay;
    endfunction

    // place a word 0 that can first be read in cycle x against the read schedule
    function automatic void consider_word0(int lane, longint arrival, longint seq);
      longint x = arrival + 2;
      longint next_boundary;
      longint previous_boundary;
      longint late;
      longint early;
      if (!may_rejoin(lane) || x <= eligible_after[lane] || seq <= w0_used_seq[lane]) return;
      w0_used_seq[lane] = seq;
      if (r_next >= x) begin
        next_boundary = r_next;
        previous_boundary = r_cur >= 0 ? r_cur : r_next - FRAME_CYCLES;
      end else begin
        previous_boundary = r_next;
        next_boundary = r_next + FRAME_CYCLES;
      end
      late  = x - previous_boundary;
      early = next_boundary - x;
      if (early <= 7 || (early == 8 && late > 8)) begin
        schedule_rejoin(lane, next_boundary, seq, int'(early) + 1);
      end else if (late == 8 && early == 8) begin
        // both readings fit, so the tick number of the frame decides once word 3 is in
        late_wait[lane] = 1'b1;
        late_d[lane] = 8;
        late_seq[lane] = seq;
        late_x[lane] = x;
        late_boundary[lane] = next_boundary;
        late_previous[lane] = previous_boundary;
      end else if (late <= 8) begin
        late_pending[lane] = 1'b1;
        late_d[lane] = int'(late);
        late_seq[lane] = seq;
        late_x[lane] = x;
        late_boundary[lane] = next_boundary;
      end else begin
        n_skew++;
        expect_event(lane * 4 + EVENT_SKEW, arrival, next_boundary + 16);
      end
    endfunction

    function automatic void rescan(int lane);
      if (w0_seq[lane] >= 0) consider_word0(lane, w0_cycle[lane], w0_seq[lane]);
    endfunction

    // the frame whose word 0 was late by exactly 8 is late for the tick it carries
    function automatic void decide_late_wait(int lane);
      lane_word_t head[WORDS_PER_FRAME];
      bit complete = 1'b1;
      logic [TICK_W-1:0] carried;
      logic [TICK_W-1:0] previous_tick;
      for (int w = 0; w < 4; w++) begin
        int index = find_arrival(lane, late_seq[lane] + w);
        if (index < 0) complete = 1'b0;
        else begin
          head[w] = arrivals[lane][index].word;
          if (head[w].data[63:60] != 4'(w)) complete = 1'b0;
        end
      end
      carried = carried_tick(head);
      previous_tick = late_previous[lane] == r_cur ? tick_final : next_tick - 1'b1;
      late_wait[lane] = 1'b0;
      if (!complete || carried == previous_tick) begin
        late_pending[lane] = 1'b1;
      end else begin
        schedule_rejoin(lane, late_boundary[lane], late_seq[lane], 9);
      end
    endfunction

    // read delay of an in-sync lane for the next row 0, from the word its FIFO will give
    function automatic int actual_delay(int lane);
      int index = find_arrival(lane, read_seq[lane]);
      if (index < 0) return 1;
      return int'(r_next - arrivals[lane][index].cycle - 1);
    endfunction

    // a late lane moves the read point by its lateness when every lane still fits the FIFO
    function automatic void decide_stretch(int lane);
      int largest = 0;
      for (int k = 0; k < NUM_LANES; k++) begin
        if (k == lane) continue;
        if (in_sync[k] && !pending_oos[k] && en_eff[k] && actual_delay(k) > largest)
          largest = actual_delay(k);
        if (rejoin_at[k] == late_boundary[lane] && rejoin_delay[k] > largest)
          largest = rejoin_delay[k];
      end
      late_pending[lane] = 1'b0;
      if (largest + late_d[lane] <= MAX_READ_DELAY) begin
        r_next = r_next + late_d[lane];
        stretched_next = 1'b1;
        for (int k = 0; k < NUM_LANES; k++) begin
          if (rejoin_at[k] == late_boundary[lane]) begin
            rejoin_at[k] = r_next;
            rejoin_delay[k] += late_d[lane];
          end
        end
        schedule_rejoin(lane, r_next, late_seq[lane] + FRAME_CYCLES, 1);
        n_stretch++;
        note(late_boundary[lane] - 1, $sformatf(
             "lane %0d late by %0d, stretch to %0d", lane, late_d[lane], r_next));
        stretch_sizes.push_back(late_d[lane]);
        expect_event(EVENT_STRETCH, late_x[lane] - 2, r_next + 16);
      end else begin
        n_skew++;
        note(late_boundary[lane] - 1, $sformatf("lane %0d late by %0d refused", lane, late_d[lane]
             ));
        expect_event(lane * 4 + EVENT_SKEW, late_x[lane] - 2, late_boundary[lane] + 16);
        rescan(lane);
      end
    endfunction

    function automatic void to_idle(longint now);
      state = ALIGN_IDLE;
      idle_since = now;
      row = -1;
      r_cur = -1;
      pending_realign = 1'b0;
      stretched_next = 1'b0;
      for (int k = 0; k < NUM_LANES; k++) begin
        in_sync[k] = 1'b0;
        pending_oos[k] = 1'b0;
        rejoin_at[k] = -1;
        late_pending[k] = 1'b0;
        late_wait[k] = 1'b0;
      end
    endfunction

    function automatic void boundary(longint now, logic [NUM_LANES-1:0] lane_en);
      bit newly_enabled[NUM_LANES];
      if (pending_realign) begin
        to_idle(now);
        return;
      end
      stretched = stretched_next;
      stretched_next = 1'b0;
      for (int k = 0; k < NUM_LANES; k++) begin
        newly_enabled[k] = 1'b0;
        if (!lane_en[k]) begin
          en_eff[k] = 1'b0;
          in_sync[k] = 1'b0;
          pending_oos[k] = 1'b0;
          rejoin_at[k] = -1;
          late_pending[k] = 1'b0;
          late_wait[k] = 1'b0;
        end else if (!en_eff[k]) begin
          en_eff[k] = 1'b1;
          in_sync[k] = 1'b0;
          eligible_after[k] = now;
          newly_enabled[k] = 1'b1;
        end
        if (pending_oos[k]) begin
          in_sync[k] = 1'b0;
          pending_oos[k] = 1'b0;
          eligible_after[k] = now;
        end
        if (rejoin_at[k] == now && en_eff[k]) begin
          in_sync[k] = 1'b1;
          delay[k] = rejoin_delay[k];
          read_seq[k] = rejoin_seq[k];
          rejoin_at[k] = -1;
          n_rejoin++;
          note(now, $sformatf("lane %0d rejoins with delay %0d", k, delay[k]));
          rejoin_delays.push_back(delay[k]);
        end
      end
      for (int k = 0; k < NUM_LANES; k++) insync_start[k] = in_sync[k] && en_eff[k];
      r_cur = now;
      r_next = now + FRAME_CYCLES;
      row = 0;
      note(now, $sformatf("tick %0d starts%s", next_tick, stretched ? " after a stretch" : ""));
      tick_counted = next_tick;
      tick_final = next_tick;
      adopted = 1'b0;
      insync_check_cycle = now + 8;
      for (int k = 0; k < NUM_LANES; k++) insync_check_value[k] = insync_start[k];
      for (int k = 0; k < NUM_LANES; k++) if (newly_enabled[k]) rescan(k);
    endfunction

    function automatic void align(longint now, logic [NUM_LANES-1:0] lane_en);
      bit considered[NUM_LANES];
      longint placed[NUM_LANES];
      int reference = -1;
      int best_mask = 0;
      int best_size = 0;
      int read_point = -1;
      longint m;
      longint first_word0;
      logic [TICK_W-1:0] first_tick;

      for (int k = 0; k < NUM_LANES; k++) begin
        considered[k] = lane_en[k] && latest_valid[k] && latest_good[k]
            && latest_c15[k] >= idle_since && latest_c15[k] <= now;
        if (considered[k] && reference < 0) reference = k;
      end
      if (reference < 0) begin
        to_idle(now + 1);
        return;
      end
      for (int k = 0; k < NUM_LANES; k++) begin
        if (considered[k])
          placed[k] = latest_w0_cycle[k] - FRAME_CYCLES * signed16(
              latest_tick[k] - latest_tick[reference]
          );
      end

      // largest set agreeing pairwise, then the one with the lowest lanes
      for (int mask = 1; mask < (1 << NUM_LANES); mask++) begin
        longint low = 0;
        longint high = 0;
        bit first = 1'b1;
        bit fits = 1'b1;
        int size = 0;
        for (int k = 0; k < NUM_LANES; k++) begin
          if (!mask[k]) continue;
          if (!considered[k]) begin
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
      for (int k = 0; k < NUM_LANES; k++) begin
        if (best_mask[k] && (read_point < 0 || placed[k] > placed[read_point])) read_point = k;
      end

      // first tick whose word 0 reaches the read-point lane after collect
      m = (now - latest_w0_cycle[read_point]) / FRAME_CYCLES + 1;
      first_word0 = latest_w0_cycle[read_point] + FRAME_CYCLES * m;
      first_tick = latest_tick[read_point] + TICK_W'(m);
      r_first = first_word0 + 2;
      for (int k = 0; k < NUM_LANES; k++) begin
        en_eff[k] = lane_en[k];
        pending_oos[k] = 1'b0;
        rejoin_at[k] = -1;
        late_pending[k] = 1'b0;
        late_wait[k] = 1'b0;
        if (best_mask[k]) begin
          in_sync[k] = 1'b1;
          delay[k] = 1 + int'(placed[read_point] - placed[k]);
          read_seq[k] = latest_w0_seq[k] + FRAME_CYCLES * signed16(first_tick - latest_tick[k]);
        end else begin
          in_sync[k] = 1'b0;
          eligible_after[k] = r_first;
        end
      end
      state = ALIGN_RUN;
      n_starts++;
      note(now, $sformatf(
           "aligned lanes %b read point %0d first tick %0d row 0 in %0d",
           best_mask,
           read_point,
           first_tick,
           r_first
           ));
      for (int k = 0; k < NUM_LANES; k++)
      if (best_mask[k]) note(now, $sformatf("lane %0d delay %0d", k, delay[k]));
      next_tick = first_tick;
      r_cur = -1;
      r_next = r_first;
      row = -1;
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
          expect_event(EVENT_ADOPT, r_cur + 1, r_cur + 17);
        end
      end
      next_tick = tick_final + 1'b1;
    endfunction

    function automatic void finish_tick(longint now);
      logic [NUM_LANES-1:0] lane_fail;
      logic [NUM_LANES-1:0] out_of_sync;
      for (int k = 0; k < NUM_LANES; k++) begin
        lane_word_t frame[WORDS_PER_FRAME];
        bit all_ok = 1'b1;
        bit head_ok = 1'b1;
        bit id_fail;
        bit tick_fail;
        bit crc_fail;
        out_of_sync[k] = !insync_start[k];
        lane_fail[k]   = 1'b1;
        if (!insync_start[k]) continue;
        for (int w = 0; w < WORDS_PER_FRAME; w++) begin
          all_ok &= read_ok[k][w];
          if (w < 4) head_ok &= read_ok[k][w];
          frame[w] = read_word[k][w];
        end
        id_fail = read_ok[k][SB_LANE_ID] && read_word[k][SB_LANE_ID].sideband != 4'(k);
        tick_fail = head_ok && carried_tick(frame) != tick_final;
        crc_fail = all_ok && frame_crc(frame) != carried_crc(frame);
        lane_fail[k] = !all_ok || id_fail || tick_fail || crc_fail;
        if (!all_ok || id_fail) begin
          n_framing++;
          expect_event(k * 4 + EVENT_FRAMING, r_cur + 1, r_cur + 17);
        end
        if (crc_fail) begin
          n_crc++;
          expect_event(k * 4 + EVENT_CRC, r_cur + 1, r_cur + 17);
        end else if (!all_ok) begin
          // a frame with missing words has no defined CRC outcome
          expect_event(k * 4 + EVENT_CRC, r_cur + 1, r_cur + 17, 1);
        end
        if (lane_fail[k])
          note(now, $sformatf(
               "lane %0d fails: reads %b lane id %b tick %b crc %b",
               k,
               all_ok,
               id_fail,
               tick_fail,
               crc_fail
               ));
        if (!all_ok || tick_fail) begin
          n_slip++;
          pending_oos[k] = 1'b1;
          eligible_after[k] = r_next;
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
      n_ticks++;
      row = -1;
      for (int k = 0; k < NUM_LANES; k++) if (pending_oos[k]) rescan(k);
    endfunction

    function automatic void read_row(longint now);
      exp_row_valid = 1'b1;
      exp_row = row;
      for (int k = 0; k < NUM_LANES; k++) begin
        read_ok[k][row] = 1'b0;
        read_present[k][row] = 1'b0;
        exp_known[k] = 1'b0;
        if (!insync_start[k]) continue;
        begin
          int index = find_arrival(k, read_seq[k]);
          read_seq[k]++;
          if (index >= 0) begin
            arrival_t item = arrivals[k][index];
            if (item.cycle <= now - 2 && item.cycle >= now - 1 - MAX_READ_DELAY) begin
              read_present[k][row] = 1'b1;
              read_arrival[k][row] = item.cycle;
              read_word[k][row] = item.word;
              read_ok[k][row] = item.word.data[63:60] == 4'(row);
            end
          end
        end
        exp_known[k] = read_ok[k][row];
        exp_word[k]  = read_word[k][row];
      end
      if (row == 3) majority();
      if (row == WORDS_PER_FRAME - 1) finish_tick(now);
      else row++;
    endfunction

    function automatic void take_word(longint now, int lane, lane_word_t word);
      arrival_t item;
      int index = word.data[63:60];
      longint seq = next_seq[lane];
      item.cycle = now;
      item.word  = word;
      arrivals[lane].push_back(item);
      next_seq[lane]++;
      if (arrivals[lane].size() > KEEP_ARRIVALS) begin
        void'(arrivals[lane].pop_front());
        base_seq[lane]++;
      end

      // frame parse for start-up
      if (index == 0) begin
        parse_count[lane] = 1;
        parse_w0_seq[lane] = seq;
        parse_w0_cycle[lane] = now;
        parse_words[lane][0] = word;
      end else if (parse_count[lane] > 0 && index == parse_count[lane]) begin
        parse_words[lane][index] = word;
        parse_count[lane]++;
      end else begin
        parse_count[lane] = 0;
      end
      if (parse_count[lane] == WORDS_PER_FRAME) begin
        parse_count[lane] = 0;
        latest_valid[lane] = 1'b1;
        latest_good[lane] = frame_crc(parse_words[lane]) == carried_crc(parse_words[lane]) &&
            parse_words[lane][SB_LANE_ID].sideband == 4'(lane);
        latest_tick[lane] = carried_tick(parse_words[lane]);
        latest_w0_cycle[lane] = parse_w0_cycle[lane];
        latest_w0_seq[lane] = parse_w0_seq[lane];
        latest_c15[lane] = now;
      end

      if (index == 0) begin
        note(now, $sformatf("lane %0d word 0 of tick %0d", lane, word.sideband));
        w0_cycle[lane] = now;
        w0_seq[lane]   = seq;
        consider_word0(lane, now, seq);
      end
      if (late_wait[lane] && seq == late_seq[lane] + 3) decide_late_wait(lane);
    endfunction

    function automatic void step(longint now, pin_t pins[NUM_LANES], logic [NUM_LANES-1:0] lane_en,
                                 bit realign);
      exp_row_valid = 1'b0;
      exp_rec_valid = 1'b0;
      for (int k = 0; k < NUM_LANES; k++) exp_known[k] = 1'b0;
      if (realign && state == ALIGN_RUN) pending_realign = 1'b1;

      if (state == ALIGN_RUN && now == r_next) boundary(now, lane_en);

      for (int k = 0; k < NUM_LANES; k++) begin
        if (pins[k].valid) begin
          lane_word_t word;
          word.data = pins[k].data;
          word.sideband = pins[k].sideband;
          take_word(now, k, word);
          if (state == ALIGN_IDLE && lane_en[k] && latest_valid[k] && latest_good[k]
              && latest_c15[k] == now && now >= idle_since) begin
            state = ALIGN_COLLECT;
            c15_first = now;
            collect_end = now + FRAME_CYCLES;
            note(now, $sformatf("collect after good frame on lane %0d", k));
          end
        end
      end

      if (state == ALIGN_COLLECT && now == collect_end) align(now, lane_en);

      if (state == ALIGN_RUN && row >= 0) read_row(now);

      for (int k = 0; k < NUM_LANES; k++) begin
        if (late_pending[k] && now == late_boundary[k] - 1) decide_stretch(k);
      end

      case (state)
        ALIGN_IDLE: state_mask = 1;
        ALIGN_COLLECT: state_mask = 2;
        default: state_mask = (r_cur < 0) ? 6 : 4;
      endcase
    endfunction
  endclass

endpackage
