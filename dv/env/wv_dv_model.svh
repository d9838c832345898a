class wv_commit;
  longint cycle;
  longint made = UNKNOWN;
  longint copy = UNKNOWN;
  wv_coef_set set;
endclass

class wv_threshold_change;
  longint cycle;
  wv_thresholds value;
endclass

class wv_value_change;
  longint cycle;
  int unsigned value;
endclass

class wv_model;
  bit eg_enable;
  bit spy_enable;
  wv_coef_set staging;
  wv_commit commits[$];
  wv_threshold_change threshold_changes[$];
  wv_value_change lane_id_changes[$];
  wv_value_change lane_enable_changes[$];
  longint realigns[$];
  longint clears[$];
  longint reset_cycle;
  wv_spy spy;
  wv_slot slots[$];
  wv_slot done[$];
  longint frame_starts[$];
  int frames_checked;
  longint latency_low;
  longint latency_high;
  longint period_low;
  longint period_high;
  longint previous_arrival;
  bit idle_since_reset;
  wv_align align;
  int late_frames;
  longint delivered_low;
  longint delivered_high;

  function new(bit eg_enable, bit spy_enable);
    this.eg_enable = eg_enable;
    this.spy_enable = spy_enable;
    staging = new();
    staging.forget();
    spy = new(spy_enable);
    reset(0);
  endfunction

  // reset of the block: registers, counters, epoch and pending frames
  function void reset(longint cycle);
    wv_threshold_change initial_thresholds = new();
    wv_value_change initial_lane_id = new();
    wv_value_change initial_enables = new();
    reset_cycle = cycle;
    commits.delete();
    initial_thresholds.cycle = cycle;
    initial_thresholds.value = new();
    threshold_changes.delete();
    threshold_changes.push_back(initial_thresholds);
    initial_lane_id.cycle = cycle;
    initial_lane_id.value = TX_LANE_ID_RESET;
    lane_id_changes.delete();
    lane_id_changes.push_back(initial_lane_id);
    initial_enables.cycle = cycle;
    initial_enables.value = 8'hFF;
    lane_enable_changes.delete();
    lane_enable_changes.push_back(initial_enables);
    realigns.delete();
    clears.delete();
    spy.reset(cycle);
    staging.forget();
    foreach (slots[i]) slots[i].dropped = 1;
    slots.delete();
    idle_since_reset = 1;
    previous_arrival = 0;
  endfunction

  function void add_slot(wv_slot slot);
    slots.push_back(slot);
    done.push_back(slot);
  endfunction

  // the latest value of a changing register whose write completed by the given cycle
  function int unsigned value_at(wv_value_change changes[$], longint cycle);
    int unsigned value = changes[0].value;
    foreach (changes[i]) if (changes[i].cycle <= cycle) value = changes[i].value;
    return value;
  endfunction

  function bit [7:0] lane_enable_at(longint cycle);
    return 8'(value_at(lane_enable_changes, cycle));
  endfunction

  function wv_thresholds thresholds_for(wv_slot slot);
    wv_thresholds value = threshold_changes[0].value;
    foreach (threshold_changes[i]) begin
      if (threshold_changes[i].cycle <= slot.t_cycle + THRESHOLD_LAST_WRITE) begin
        value = threshold_changes[i].value;
      end
    end
    return value;
  endfunction

  // tick T uses every commit requested by t_(T-1) + 2; the first tick of a run uses those made two
  // cycles before its row 0 or earlier, because a request still pending at the row 0 waits for it
  function void set_for(wv_slot slot, output wv_coef_set set, output bit [7:0] epoch,
                        output bit configured);
    longint last = slot.t_cycle - 16 - slot.stretch + COMMIT_LAST_WRITE;
    int count = 0;
    if (align != null && align.run_starts_at(slot.t_cycle + ROW0_READ))
      last = slot.t_cycle + ROW0_READ - 2;
    set = null;
    foreach (commits[i]) begin
      longint made = made_of(i);
      if ((made == UNKNOWN ? commits[i].cycle : made) <= last) begin
        count++;
        set = commits[i].set;
      end
    end
    epoch = 8'(count);
    configured = count > 0;
  endfunction

  function wv_tick_result expect_slot(wv_slot slot);
    wv_frame_info_t info;
    wv_coef_set set;
    info.tick = slot.tick;
    info.lane_id = 4'(value_at(lane_id_changes, slot.t_cycle + LATENCY - 2));
    info.lane_fail = slot.lane_fail;
    info.out_of_sync = slot.out_of_sync;
    info.adopted = slot.adopted;
    info.stretched = slot.stretched;
    info.moved = slot.moved;
    set_for(slot, set, info.epoch, info.configured);
    return wv_tick_result::compute(slot.towers, set, thresholds_for(slot), info, eg_enable);
  endfunction

  // a complete output frame whose word 0 was on the pins in the given cycle
  function void frame_received(wv_frame frame, longint arrival);
    wv_slot slot;
    string  label;
    while (slots.size() > 0 && slots[0].t_cycle + LATENCY < arrival - 8) begin
      check(0, $sformatf(
            "no frame for tick %0d, due in cycle %0d", slots[0].tick, slots[0].t_cycle + LATENCY));
      slots[0].dropped = 1;
      void'(slots.pop_front());
    end
    if (slots.size() == 0 || !slots[0].finished) begin
      check(0, $sformatf(
            "unexpected output frame, tick %0d, word 0 in cycle %0d", frame.tick(), arrival));
      return;
    end
    slot = slots.pop_front();
    slot.received = 1;
    slot.arrival = arrival;
    slot.actual = frame;
    label = $sformatf("frame of tick %0d (cycle %0d)", slot.tick, arrival);
    check(arrival == slot.t_cycle + LATENCY, $sformatf(
          "%s: latency %0d cycles, expected %0d (t_T = %0d)",
          label,
          arrival - slot.t_cycle,
          LATENCY,
          slot.t_cycle
          ));
    if (frames_checked == 0 || arrival - slot.t_cycle < latency_low)
      latency_low = arrival - slot.t_cycle;
    if (frames_checked == 0 || arrival - slot.t_cycle > latency_high)
      latency_high = arrival - slot.t_cycle;

    // latency from the last word 15 of the lanes that delivered the tick
    if (slot.last_delivered >= 0) begin
      longint delivered = arrival - slot.last_delivered;
      if (delivered_low == 0 || delivered < delivered_low) delivered_low = delivered;
      if (delivered > delivered_high) delivered_high = delivered;
      if (delivered != LATENCY) begin
        late_frames++;
        note($sformatf(
             "%s: %0d cycles after the last word delivered (fastest read delay %0d)",
             label,
             delivered,
             slot.fastest_delay
             ));
      end
    end
    if (previous_arrival > 0 && !slot.stretched && !slot.moved) begin
      if (period_low == 0 || arrival - previous_arrival < period_low)
        period_low = arrival - previous_arrival;
      if (arrival - previous_arrival > period_high) period_high = arrival - previous_arrival;
    end
    previous_arrival = arrival;
    slot.expected = expect_slot(slot);
    compare_frames(slot.expected.frame, frame, label);
    frames_checked++;
  endfunction

  // expected response and write effects by address
  function int expected_slverr(bit [15:0] addr, bit write, longint setup = UNKNOWN);
    if (addr[1:0] != 0) return 1;
    case (addr)
      'h0000, 'h0004, 'h0008, 'h000C, 'h0010, 'h0020, 'h0024, 'h0028, 'h002C, 'h0030, 'h0040, 'h0044,
      'h0048:
      return 0;
      'h0050: return spy_enable ? 0 : 1;
      default: ;
    endcase
    if (addr >= 'h0100 && addr < 'h0180) return 0;
    if (addr >= 'h1000 && addr < 'h2000) return addr[3:2] == 2'b11 ? 1 : 0;
    if (addr >= 'h2000 && addr < 'h2800) begin
      if (addr[3:2] == 2'b11 || !spy_enable) return 1;
      if (write) return 0;
      return spy.window_error(setup);
    end
    return 1;
  endfunction

  function bit [31:0] masked_threshold(bit [15:0] addr, bit [31:0] value);
    case (addr)
      'h0020, 'h002C, 'h0030: return value & 32'h1F_FFFF;
      'h0024: return value & 32'hF_FFFF;
      default: return value & 32'hFF;
    endcase
  endfunction

  // value a read returns, when the model knows it
  function bit expected_read(bit [15:0] addr, output bit [31:0] value,
                             input longint setup = UNKNOWN);
    wv_thresholds thr = threshold_changes[threshold_changes.size()-1].value;
    int row = addr[7:4];
    int col = addr[11:8];
    value = '0;

    // the read data of a spy read answered with PSLVERR is not given
    if (spy_enable && addr >= 'h2000 && addr < 'h2800 && addr[3:2] != 2'b11)
      return spy.window_read(addr, setup, value);
    if (expected_slverr(addr, 0, setup) == 1) return 1;
    case (addr)
      'h0000: value = ID_VALUE;
      'h0004: value = {16'h0000, 8'(LATENCY), 6'b0, spy_enable, eg_enable};
      'h0008: value = {24'h0, 8'(value_at(lane_enable_changes, 64'h7FFF_FFFF_FFFF_FFFF))};
      'h0010: value = {28'h0, 4'(value_at(lane_id_changes, 64'h7FFF_FFFF_FFFF_FFFF))};
      'h0020: value = thr.jet;
      'h0024: value = thr.eg;
      'h0028: value = thr.em_cut;
      'h002C: value = thr.iso;
      'h0030: value = thr.ht;
      'h0050: return spy.control_at(setup, value);
      default: begin
        if (addr >= 'h1000 && addr < 'h2000) begin
          case (addr[3:2])
            2'd0: begin
              value = staging.word_a(row, col);
              return staging.known[row][col][0];
            end
            2'd1: begin
              value = staging.word_b(row, col);
              return staging.known[row][col][1];
            end
            default: begin
              value = staging.word_pedestal(row, col);
              return staging.known[row][col][2];
            end
          endcase
        end
        return 0;
      end
    endcase
    return 1;
  endfunction

  function void write_effect(bit [15:0] addr, bit [31:0] data, longint cycle);
    int row = addr[7:4];
    int col = addr[11:8];
    case (addr)
      'h0008: begin
        wv_value_change enables = new();
        enables.cycle = cycle;
        enables.value = data[7:0];
        lane_enable_changes.push_back(enables);
        if (data[8]) realigns.push_back(cycle);
        if (data[9]) begin
          wv_commit commit = new();
          commit.cycle = cycle;
          commit.set   = staging.copy();
          commits.push_back(commit);
        end
        if (data[10]) clears.push_back(cycle);
      end
      'h0010: begin
        wv_value_change lane_id = new();
        lane_id.cycle = cycle;
        lane_id.value = data[3:0];
        lane_id_changes.push_back(lane_id);
      end
      'h0020, 'h0024, 'h0028, 'h002C, 'h0030: begin
        wv_threshold_change change = new();
        change.cycle = cycle;
        change.value = threshold_changes[threshold_changes.size()-1].value.copy();
        case (addr)
          'h0020:  change.value.jet = masked_threshold(addr, data);
          'h0024:  change.value.eg = masked_threshold(addr, data);
          'h0028:  change.value.em_cut = masked_threshold(addr, data);
          'h002C:  change.value.iso = masked_threshold(addr, data);
          default: change.value.ht = masked_threshold(addr, data);
        endcase
        threshold_changes.push_back(change);
      end
      'h0050: spy.write(cycle, data);
      default: begin
        if (addr >= 'h1000 && addr < 'h2000) begin
          case (addr[3:2])
            2'd0: begin
              staging.a_s[row][col] = data[13:0];
              staging.a_c[row][col] = data[29:16];
              staging.known[row][col][0] = 1;
            end
            2'd1: begin
              staging.b_s[row][col] = data[13:0];
              staging.b_c[row][col] = data[29:16];
              staging.known[row][col][1] = 1;
            end
            2'd2: begin
              staging.ped_s[row][col] = data[9:0];
              staging.ped_c[row][col] = data[25:16];
              staging.known[row][col][2] = 1;
            end
            default: ;
          endcase
        end
      end
    endcase
  endfunction

  // slots read for certain, in order
  function bit certain(wv_slot slot);
    return !slot.dropped;
  endfunction

  // cycle of the staging to active copy of a commit requested in cycle w, or UNKNOWN
  function longint copy_cycle(longint w);
    int first = -1;
    if (idle_since_reset) return w + 1;

    // out of run, the copy follows the request unless a tick read before still enters the solver
    if (align != null) begin
      int run_request = align.run_state_at(w);
      int run_next = align.run_state_at(w + 1);
      if (run_request == UNKNOWN || run_request == 0 && run_next == UNKNOWN) return UNKNOWN;

      // pending when the aligner enters run, so copied with row 15 of the first tick read
      if (run_request == 0 && run_next == 1) return w + 1 - ROW0_READ + 3;
      if (run_request == 0) begin
        longint copy = w + 1;
        foreach (done[i]) begin
          if (done[i].t_cycle >= reset_cycle && !done[i].dropped &&
              done[i].t_cycle + ROW0_READ < w && done[i].t_cycle + 3 > copy)
            copy = done[i].t_cycle + 3;
        end
        return copy;
      end
    end
    for (int i = done.size() - 1; i >= 0; i--) begin
      if (done[i].t_cycle < reset_cycle || done[i].t_cycle + COMMIT_LAST_WRITE < w) break;
      first = i;
    end
    if (first < 0 && done.size() > 0 && certain(done[done.size()-1]) && align != null) begin
      longint upcoming = align.upcoming_t(w);
      if (upcoming != UNKNOWN && done[done.size()-1].t_cycle + ROW0_READ <= w) return upcoming + 3;
    end
    if (first < 1) return UNKNOWN;
    if (!certain(done[first]) || !certain(done[first-1])) return UNKNOWN;
    if (done[first-1].t_cycle < reset_cycle || done[first-1].t_cycle + ROW0_READ > w)
      return UNKNOWN;
    return done[first].t_cycle + 3;
  endfunction

  // a request that completes in the copy cycle of the one before counts as made a cycle later
  function longint made_of(int index);
    wv_commit commit = commits[index];
    if (commit.made == UNKNOWN) begin
      longint previous = index > 0 ? copy_of(commits[index-1]) : -1;
      if (index > 0 && previous == UNKNOWN) return UNKNOWN;
      commit.made = previous == commit.cycle ? commit.cycle + 1 : commit.cycle;
    end
    return commit.made;
  endfunction

  function longint copy_of(wv_commit commit);
    if (commit.copy == UNKNOWN) begin
      int index = -1;
      longint made;
      foreach (commits[i]) if (commits[i] == commit) index = i;
      made = index >= 0 ? made_of(index) : commit.cycle;
      if (made != UNKNOWN) commit.copy = copy_cycle(made);
    end
    return commit.copy;
  endfunction

  // the cycle in which a held staging or commit write completes, or UNKNOWN
  function longint release_cycle(longint access);
    longint copy;
    if (commits.size() == 0) return access;
    if (commits[commits.size()-1].cycle >= access) return access;
    copy = copy_of(commits[commits.size()-1]);
    if (copy == UNKNOWN) return UNKNOWN;
    return access <= copy ? copy : access;
  endfunction

  // number of copies made by the end of the given cycle, or UNKNOWN
  function int epoch_at(longint cycle);
    int count = 0;
    foreach (commits[i]) begin
      longint copy = copy_of(commits[i]);
      if (copy == UNKNOWN) return UNKNOWN;
      if (copy <= cycle) count++;
    end
    return count;
  endfunction

  function bit pending_at(longint cycle, output bit known);
    known = 1;
    foreach (commits[i]) begin
      longint copy = copy_of(commits[i]);
      if (copy == UNKNOWN) begin
        known = 0;
        return 0;
      end
      if (cycle > commits[i].cycle && cycle <= copy) return 1;
    end
    return 0;
  endfunction

  function longint last_clear(longint limit);
    longint value = reset_cycle;
    foreach (clears[i]) if (clears[i] <= limit && clears[i] > value) value = clears[i];
    return value;
  endfunction

  // value of a counter read with its setup in cycle s; ambiguous when an event is too close
  function int unsigned counter_value(string name, int lane, longint s, output bit ambiguous);
    longint cleared = last_clear(s - 1);
    int unsigned count = 0;
    ambiguous = 0;
    if (name == "FRAMES_SENT") begin
      foreach (frame_starts[i]) begin
        longint event_cycle = frame_starts[i];
        if (event_cycle < reset_cycle) continue;
        if (event_cycle >= s - 2 && event_cycle <= s + 1) ambiguous = 1;
        if (event_cycle >= cleared && event_cycle <= s - 1) count++;
      end
      return count;
    end
    foreach (done[i]) begin
      wv_slot slot = done[i];
      longint event_cycle = slot.t_cycle + LANE_EVENT_DELAY;
      bit counted;
      if (slot.dropped && !slot.received) continue;
      if (slot.t_cycle < reset_cycle) continue;
      case (name)
        "CRC_ERR": counted = slot.crc_event[lane];
        "FRAMING_ERR": counted = slot.framing_event[lane];
        "SLIP": counted = slot.slip_event[lane];
        "SKEW_ERR": counted = slot.skew_event[lane];
        "ADOPTIONS": counted = slot.adopted;
        "STRETCHES": counted = slot.stretch_event;
        default: counted = 0;
      endcase
      if (!counted) continue;
      if (event_cycle >= s - 6 && event_cycle <= s + 2) ambiguous = 1;
      if (event_cycle >= cleared && event_cycle <= s - 1) count++;
    end
    if (align != null && align.event_near(s)) ambiguous = 1;
    return count > 65535 ? 65535 : count;
  endfunction
endclass
