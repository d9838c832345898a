// one track slot
class wv_pf_track_slot;
  int state;
  bit good;
  bit used;
  wv_pf_rx_frame frame;
  longint read_p;

  function new();
    empty();
  endfunction

  function void empty();
    state  = 0;
    good   = 0;
    used   = 0;
    frame  = null;
    read_p = NEVER;
  endfunction

  function bit under_read(longint cycle);
    return read_p != NEVER && cycle >= read_p && cycle <= read_p + TRACKS - 1;
  endfunction

  function bit [3:0] status();
    return {used, good, 2'(state)};
  endfunction
endclass

// the pass of one calo frame and its output frame
class wv_pf_pass;
  int id;
  wv_pf_rx_frame calo;
  longint c;
  longint p;
  wv_pf_regs_t regs;
  int slot;
  wv_pf_rx_frame track;
  bit calo_error;
  bit missing;
  bit track_error;
  bit no_vertex;
  bit vertex_valid;
  int vertex_z;
  wv_pf_object_t objects[OBJECTS];
  wv_pf_track_t tracks[TRACKS];
  bit used[TRACKS];
  bit pv[TRACKS];
  bit fake[TRACKS];
  int link[TRACKS];
  bit [29:0] charged[TRACKS];
  longint unsigned linked[OBJECTS];
  longint unsigned alpha[OBJECTS];
  longint residual[OBJECTS];
  int unsigned weight[OBJECTS];
  longint unsigned weighted[OBJECTS];
  bit [29:0] neutral[OBJECTS];
  wv_pf_frame out;

  function bit [15:0] tick();
    return calo.tick();
  endfunction

  function bit [2:0] charged_type(int j);
    return charged[j][28:26];
  endfunction

  function bit [2:0] neutral_type(int i);
    return neutral[i][28:26];
  endfunction

  function string describe();
    string flags = "";
    if (calo_error) flags = {flags, ", calo error"};
    if (missing) flags = {flags, ", track frame missing"};
    if (track_error) flags = {flags, ", track error"};
    if (no_vertex) flags = {flags, ", no vertex"};
    return $sformatf(
        "pass %0d of tick %04h (c %0d, p %0d, slot %0d%s)", id, tick(), c, p, slot, flags
    );
  endfunction
endclass

// reference model of the correlator, stepped once a cycle with what is on the pins
class wv_pf_model;
  int track_wait;
  int latency;
  bit verbose;

  // registers
  wv_pf_regs_t regs;
  longint unsigned counters[COUNTERS];

  // receivers, track slots and passes
  wv_pf_receiver rx[LANES];
  wv_pf_track_slot slots[2];
  int turn;
  bit in_reset;
  wv_pf_rx_frame placing[$];
  wv_pf_rx_frame deciding[$];
  wv_pf_rx_frame recent_tracks[$];
  wv_pf_pass waiting[$];
  wv_pf_pass finished[$];
  int passes;

  // counter events, output words and register values by cycle
  int unsigned events[longint];
  wv_pf_tx_expect_t expected[longint];
  wv_pf_regs_t held[longint];
  longint last_expected;
  longint last_clear;

  // scenario counts for tests
  int stats[string];

  function new(int track_wait);
    this.track_wait = track_wait;
    latency = track_wait + LATENCY_EXTRA;
    verbose = 0;
    passes = 0;
    for (int lane = 0; lane < LANES; lane++) rx[lane] = new(lane);
    for (int x = 0; x < 2; x++) slots[x] = new();
    in_reset = 0;
    reset(0);
  endfunction

  function void count(string what, int amount = 1);
    if (!stats.exists(what)) stats[what] = 0;
    stats[what] += amount;
  endfunction

  function int stat(string what);
    return stats.exists(what) ? stats[what] : 0;
  endfunction

  // reset

  function wv_pf_regs_t reset_regs();
    wv_pf_regs_t value;
    value.puppi_en = 1;
    value.calo_lane_id = CALO_LANE_ID_RESET;
    value.track_lane_id = TRACK_LANE_ID_RESET;
    value.out_lane_id = OUT_LANE_ID_RESET;
    for (int i = 0; i < SETTINGS; i++) value.value[i] = setting_reset(i);
    return value;
  endfunction

  // a cycle in which the block is in reset or leaving it
  function void reset(longint cycle);
    if (in_reset) return;
    in_reset = 1;
    regs = reset_regs();
    foreach (counters[i]) counters[i] = 0;
    foreach (rx[lane]) rx[lane].clear();
    foreach (slots[x]) slots[x].empty();
    turn = 0;
    placing.delete();
    deciding.delete();
    recent_tracks.delete();
    waiting.delete();
    events.delete();
    expected.delete();
    last_expected = NEVER;
    last_clear = NEVER;
    count("resets");
    if (verbose) note($sformatf("model: reset in cycle %0d", cycle));
  endfunction

  // registers

  function bit address_error(bit [15:0] addr);
    if (addr[1:0] != 0) return 1;
    if (addr inside {REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_CALO_LANE_ID, REG_TRACK_LANE_ID,
                     REG_OUT_LANE_ID}) begin
      return 0;
    end
    if (addr >= REG_SETTING_BASE && addr < REG_SETTING_BASE + 4 * SETTINGS) return 0;
    if (addr >= REG_COUNTER_BASE && addr < REG_COUNTER_BASE + 4 * COUNTERS) return 0;
    return 1;
  endfunction

  function bit [31:0] status();
    return {23'h0, 1'(turn), slots[1].status(), slots[0].status()};
  endfunction

  function bit [31:0] build_value();
    return {8'h0, 8'(latency), 12'h0, 4'(track_wait)};
  endfunction

  // the value that a read whose setup cycle is this cycle returns; call before step()
  function bit [31:0] read_value(bit [15:0] addr);
    if (address_error(addr)) return '0;
    case (addr)
      REG_ID: return ID_VALUE;
      REG_BUILD: return build_value();
      REG_CTRL: return {31'h0, regs.puppi_en};
      REG_STATUS: return status();
      REG_CALO_LANE_ID: return {28'h0, regs.calo_lane_id};
      REG_TRACK_LANE_ID: return {28'h0, regs.track_lane_id};
      REG_OUT_LANE_ID: return {28'h0, regs.out_lane_id};
      default: begin
        if (addr >= REG_COUNTER_BASE) return 32'(counters[(addr-REG_COUNTER_BASE)/4]);
        return regs.value[(addr-REG_SETTING_BASE)/4];
      end
    endcase
  endfunction

  function void apply_write(longint cycle, bit [15:0] addr, bit [31:0] data);
    if (address_error(addr)) return;
    case (addr)
      REG_CTRL: begin
        regs.puppi_en = data[0];
        if (data[1]) begin
          foreach (counters[i]) counters[i] = 0;
          last_clear = cycle;
          count("clears");
        end
      end
      REG_CALO_LANE_ID:  regs.calo_lane_id = data[3:0];
      REG_TRACK_LANE_ID: regs.track_lane_id = data[3:0];
      REG_OUT_LANE_ID:   regs.out_lane_id = data[3:0];
      default: begin
        if (addr >= REG_SETTING_BASE && addr < REG_SETTING_BASE + 4 * SETTINGS) begin
          int setting = (addr - REG_SETTING_BASE) / 4;
          regs.value[setting] = data & setting_mask(setting);
        end
      end
    endcase
  endfunction

  // counters

  function void schedule(longint cycle, int counter);
    longint key = cycle * COUNTERS + counter;
    if (!events.exists(key)) events[key] = 0;
    events[key]++;
  endfunction

  function void apply_events(longint cycle);
    for (int counter = 0; counter < COUNTERS; counter++) begin
      longint key = cycle * COUNTERS + counter;
      if (events.exists(key)) begin
        longint unsigned sum = counters[counter] + events[key];
        if (last_clear == cycle) count({"clear with ", counter_name(counter)});
        if (sum >= counter_limit(counter)) begin
          if (counters[counter] < counter_limit(counter))
            count({"saturated ", counter_name(counter)});
          sum = counter_limit(counter);
        end
        counters[counter] = sum;
        events.delete(key);
      end
    end
  endfunction

  // pass start: slot selection, association, linking, candidates and the output frame

  function int select_slot(wv_pf_pass pass);
    bit match[2];
    for (int x = 0; x < 2; x++) begin
      match[x] = slots[x].state == 2 && slots[x].good && !slots[x].used &&
          slots[x].frame.tick() == pass.tick();
    end
    if (match[0] && match[1]) begin
      count("both slots matched");
      return 1 - turn;
    end
    if (match[0]) return 0;
    if (match[1]) return 1;
    return -1;
  endfunction

  function bit track_error_near(longint p);
    foreach (recent_tracks[i]) begin
      longint c = recent_tracks[i].c();
      if (c >= p - 18 && c <= p - 2 && !recent_tracks[i].good()) return 1;
    end
    return 0;
  endfunction

  // a calo frame with an input error reads no slot, because its tick number cannot be trusted
  function void start_pass(wv_pf_pass pass, longint cycle);
    bit [11:0] flags = pass.calo.flags();
    pass.regs = regs;
    pass.calo_error = !pass.calo.good() || flags[5];
    pass.slot = pass.calo_error ? -1 : select_slot(pass);
    pass.missing = !pass.calo_error && pass.slot < 0;
    pass.track = pass.slot < 0 ? null : slots[pass.slot].frame;
    pass.track_error = pass.missing && track_error_near(cycle);
    if (pass.missing) begin
      schedule(cycle, TRACK_MISSING);
      count("track frame missing");
    end else if (pass.slot >= 0) begin
      slots[pass.slot].read_p = cycle;
      count($sformatf("used at offset %0d", pass.track.c() - (pass.c + track_wait)));
    end
    compute(pass);
    emit(pass);
    finished.push_back(pass);
    if (finished.size() > 256) void'(finished.pop_front());
    if (verbose) note($sformatf("model: %s", pass.describe()));
  endfunction

  function void compute(wv_pf_pass pass);
    wv_pf_regs_t set = pass.regs;
    longint unsigned sum;
    for (int i = 0; i < OBJECTS; i++) begin
      pass.objects[i] = decode_object(i, pass.calo.data[i][59:0], pass.calo_error);
      pass.linked[i]  = 0;
      pass.alpha[i]   = 0;
    end
    pass.vertex_valid = 0;
    pass.vertex_z = 0;
    if (pass.track != null) begin
      pass.vertex_valid = pass.track.data[0][53];
      pass.vertex_z = signed10(pass.track.data[0][52:43]);
    end
    pass.no_vertex = pass.track != null && !pass.vertex_valid;
    if (pass.no_vertex) schedule(pass.p, NO_VERTEX);
    if (pass.calo_error) count("calo input error");
    if (pass.track_error) count("track input error flagged");
    if (pass.no_vertex) count("no vertex");

    // association and linking
    for (int j = 0; j < TRACKS; j++) begin
      wv_pf_track_t track;
      int best = -1;
      int best_d = 0;
      if (pass.track != null) track = decode_track(pass.track.data[j][59:0]);
      else begin
        track.valid = 0;
        track.pt = 0;
        track.eta = 0;
        track.phi = 0;
        track.z0 = 0;
        track.quality = 0;
        track.charge = 0;
      end
      pass.tracks[j] = track;
      pass.used[j] = track.valid && track.quality >= set.value[QUALITY_MIN];
      pass.pv[j] = pass.used[j] && (!pass.vertex_valid ||
          (track.z0 - pass.vertex_z <= int'(set.value[DZ_MAX]) &&
           pass.vertex_z - track.z0 <= int'(set.value[DZ_MAX])));
      if (pass.used[j]) begin
        for (int i = JETS; i < OBJECTS; i++) begin
          int d = delta_r2(track.eta, track.phi, pass.objects[i].eta, pass.objects[i].phi);
          if (pass.objects[i].valid && d <= int'(set.value[R_EM2]) && best >= 0 && d == best_d) begin
            count("link ties");
          end
          if (pass.objects[i].valid && d <= int'(set.value[R_EM2]) && (best < 0 || d < best_d)) begin
            best   = i;
            best_d = d;
          end
        end
        if (best < 0) begin
          for (int i = 0; i < JETS; i++) begin
            int d = delta_r2(track.eta, track.phi, pass.objects[i].eta, pass.objects[i].phi);
            if (pass.objects[i].valid && d <= int'(set.value[R_HAD2]) && best >= 0 && d == best_d) begin
              count("link ties");
            end
            if (pass.objects[i].valid && d <= int'(set.value[R_HAD2]) && (best < 0 || d < best_d)) begin
              best   = i;
              best_d = d;
            end
          end
        end
      end
      if (pass.used[j] && pass.vertex_valid && (track.z0 - pass.vertex_z == int'(set.value[DZ_MAX]) ||
                                                pass.vertex_z - track.z0 == int'(set.value[DZ_MAX]))) begin
        count("z0 at DZ_MAX");
      end
      pass.link[j] = best;
      pass.fake[j] = pass.used[j] && best < 0 && track.pt > set.value[TRACK_PT_MAX];
      if (pass.fake[j]) begin
        schedule(pass.p + j + 6, FAKE_TRACKS);
        count("fakes");
      end
      if (best >= 0) pass.linked[best] += track.pt;

      // charged candidate
      if (!pass.used[j] || pass.fake[j]) begin
        pass.charged[j] = '0;
      end else begin
        bit [2:0] kind = TYPE_CHARGED_HADRON;
        if (!pass.pv[j]) begin
          kind = TYPE_PILE_UP;
        end else if (best >= JETS) begin
          longint unsigned g = pass.objects[best].energy;
          if (longint'(track.pt) <= g + (g >> set.value[ELE_TOL_SHIFT])) kind = TYPE_ELECTRON;
        end
        pass.charged[j] = candidate_bits(track.pt, track.eta, track.phi, kind, track.charge);
        if (kind == TYPE_PILE_UP) count("pile-up");
        else if (kind == TYPE_ELECTRON) count("electrons");
        else count("charged hadrons");
        if (best >= JETS) count("linked to e/g");
        else if (best >= 0) count("linked to jets");
      end
    end

    // PUPPI sums, exact with two guard bits, then alpha
    for (int i = 0; i < OBJECTS; i++) begin
      if (!pass.objects[i].valid) continue;
      sum = 0;
      for (int j = 0; j < TRACKS; j++) begin
        int d = delta_r2(
            pass.tracks[j].eta, pass.tracks[j].phi, pass.objects[i].eta, pass.objects[i].phi
        );
        if (!pass.pv[j] || pass.fake[j]) continue;
        if (d < 1 || d < int'(set.value[RMIN2]) || d > int'(set.value[R0_2])) continue;
        sum += puppi_term(pass.tracks[j].pt, d);
      end
      pass.alpha[i] = sum >> 2;
      if (pass.alpha[i] > 0) count("alpha above zero");
      if (pass.alpha[i] > 0 && pass.alpha[i] < 8) count("alpha below 8");
    end

    // residuals and neutral candidates
    for (int i = 0; i < OBJECTS; i++) begin
      wv_pf_object_t object = pass.objects[i];
      bit is_jet = i < JETS;
      longint r = longint'(object.energy) - longint'(pass.linked[i]);
      longint unsigned minimum;
      pass.neutral[i]  = '0;
      pass.weight[i]   = 0;
      pass.weighted[i] = 0;
      if (is_jet && object.valid) begin
        for (int m = JETS; m < OBJECTS; m++) begin
          wv_pf_object_t cluster = pass.objects[m];
          if (!cluster.valid) continue;
          if (cluster.row - object.row > 2 || object.row - cluster.row > 2) continue;
          if (cluster.column - object.column > 2 || object.column - cluster.column > 2) continue;
          r -= longint'(cluster.energy > pass.linked[m] ? cluster.energy : pass.linked[m]);
          count("cluster inside a jet window");
        end
      end
      pass.residual[i] = r;
      if (!object.valid) continue;
      if (r < 0) r = 0;
      minimum = is_jet ? set.value[NEUTRAL_PT_MIN] : set.value[PHOTON_PT_MIN];
      if (longint'(r) < longint'(minimum)) continue;
      pass.weight[i] = puppi_weight(
          set.puppi_en,
          alpha_code(
              pass.alpha[i]
          ),
          is_jet ? set.value[ALPHA_ZERO_NEUTRAL] : set.value[ALPHA_ZERO_PHOTON],
          is_jet ? set.value[SLOPE_NEUTRAL] : set.value[SLOPE_PHOTON]
      );
      pass.weighted[i] = (longint'(r) * pass.weight[i]) / 256;
      if (pass.weighted[i] < set.value[OUT_PT_MIN]) continue;
      pass.neutral[i] = candidate_bits(
          32'(pass.weighted[i]),
          object.eta,
          object.phi,
          is_jet ? TYPE_NEUTRAL_HADRON : TYPE_PHOTON,
          1'b0
      );
      count(pick(is_jet, "neutral hadrons", "photons"));
      if (pass.weight[i] > 0 && pass.weight[i] < 256) count("weights between 0 and 1");
      if (pass.weighted[i] > 16383) count("neutrals saturated");
    end
  endfunction

  // output frame on the pins from c + L
  function void emit(wv_pf_pass pass);
    wv_pf_frame out = new();
    bit [11:0] flags = '0;
    bit [11:0] calo_flags = pass.calo.flags();
    longint first_word = pass.c + latency;
    for (int w = 0; w < 8; w++) out.data[w][59:0] = {pass.charged[2*w+1], pass.charged[2*w]};
    for (int n = 0; n < 4; n++) begin
      out.data[8+n][59:0]  = {pass.neutral[2*n+1], pass.neutral[2*n]};
      out.data[12+n][59:0] = {pass.neutral[JETS+2*n+1], pass.neutral[JETS+2*n]};
    end
    flags[FLAG_LANE_ERROR] = calo_flags[0];
    flags[FLAG_CALO_ERROR] = pass.calo_error;
    flags[FLAG_TRACK_MISSING] = pass.missing;
    flags[FLAG_TRACK_ERROR] = pass.track_error;
    flags[FLAG_NO_VERTEX] = pass.no_vertex;
    out.set_tick(pass.tick());
    out.set_lane_id(pass.regs.out_lane_id);
    out.set_flags(flags);
    out.seal();
    pass.out = out;
    for (int w = 0; w < WORDS; w++) begin
      wv_pf_tx_expect_t word;
      word.data = out.data[w];
      word.sideband = out.sideband[w];
      word.pass = pass.id;
      word.word = w;
      expected[first_word+w] = word;
    end
    last_expected = first_word + WORDS - 1;
    schedule(first_word, FRAMES_OUT);
    count("passes");
  endfunction

  // track frames in cycle f + 1: dropped, or written to the slot of the turn
  function void place(wv_pf_rx_frame frame, longint cycle, int selected, ref bit start_write[2]);
    int x = turn;
    wv_pf_track_slot slot = slots[x];
    if (slot.under_read(cycle) && frame.s < slot.read_p - 1) begin
      frame.dropped = 1;
      schedule(cycle, TRACK_DROPPED);
      count("dropped");
      if (verbose) note($sformatf("model: %s dropped in cycle %0d", frame.describe(), cycle));
      return;
    end
    if (slot.under_read(cycle)) count("written behind a pass");
    if (slot.state == 2 && slot.good && !slot.used && selected != x) begin
      schedule(cycle, TRACK_UNUSED);
      count("unused");
    end
    frame.slot = x;
    start_write[x] = 1;
    slot.frame = frame;
    turn = 1 - x;
  endfunction

  // end of one cycle in which the block is out of reset
  function void step(longint cycle, wv_pf_word_t calo, wv_pf_word_t track, bit write_done,
                     bit [15:0] write_addr, bit [31:0] write_data);
    int selected = -1;
    bit start_write[2] = '{0, 0};
    bit [3:0] complete[2] = '{0, 0};
    wv_pf_word_t words[LANES];
    in_reset = 0;
    held[cycle] = regs;
    if (held.exists(cycle - 64)) held.delete(cycle - 64);

    // passes that start now see the slots of this cycle
    while (waiting.size() > 0 && waiting[0].p <= cycle) begin
      wv_pf_pass pass = waiting.pop_front();
      start_pass(pass, cycle);
      selected = pass.slot;
    end

    // track frames that started last cycle
    while (placing.size() > 0 && placing[0].f + 1 <= cycle)
    place(placing.pop_front(), cycle, selected, start_write);

    // outcomes decided in s + 16
    while (deciding.size() > 0 && deciding[0].c() + 1 <= cycle) begin
      wv_pf_rx_frame frame = deciding.pop_front();
      bit [11:0] flags = frame.flags();
      if (frame.crc_error) schedule(cycle, frame.lane == CALO ? CALO_CRC_ERR : TRACK_CRC_ERR);
      if (frame.framing_error || frame.lane_id_error) begin
        schedule(cycle, frame.lane == CALO ? CALO_FRAMING_ERR : TRACK_FRAMING_ERR);
      end
      if (frame.lane == CALO && frame.good() && flags[5]) begin
        schedule(cycle, CALO_UPSTREAM_ERR);
        count("upstream error");
      end
      count({lane_name(frame.lane), " ", frame.outcome()});
      if (frame.lane == TRACK) begin
        recent_tracks.push_back(frame);
        if (frame.slot >= 0 && !frame.dropped) complete[frame.slot] = {frame.good(), 1'b1};
      end
    end
    while (recent_tracks.size() > 0 && recent_tracks[0].c() < cycle - 40)
    void'(recent_tracks.pop_front());

    // receivers
    words[CALO]  = calo;
    words[TRACK] = track;
    for (int lane = 0; lane < LANES; lane++) begin
      wv_pf_receiver receiver = rx[lane];
      receiver.step(cycle, words[lane], lane == CALO ? regs.calo_lane_id : regs.track_lane_id);
      if (receiver.started != null) begin
        schedule(cycle + 1, lane == CALO ? CALO_FRAMES_IN : TRACK_FRAMES_IN);
        count({lane_name(lane), " frames"});
        if (receiver.started.f != receiver.started.s) count({lane_name(lane), " back-dated"});
        if (lane == TRACK) placing.push_back(receiver.started);
      end
      if (receiver.stray) begin
        schedule(cycle + 1, lane == CALO ? CALO_STRAYS : TRACK_STRAYS);
        count({lane_name(lane), " strays"});
      end
      if (receiver.lost) begin
        schedule(cycle + 1, lane == CALO ? CALO_LOST : TRACK_LOST);
        count({lane_name(lane), " lost"});
      end
      if (receiver.ended != null) begin
        deciding.push_back(receiver.ended);
        if (lane == CALO) begin
          wv_pf_pass pass = new();
          pass.id = passes++;
          pass.calo = receiver.ended;
          pass.c = receiver.ended.c();
          pass.p = pass.c + track_wait + 1;
          waiting.push_back(pass);
        end
        if (verbose) note($sformatf("model: %s", receiver.ended.describe()));
      end
    end

    // slot states at the end of the cycle; a write start clears the read bit of the same cycle
    if (selected >= 0) slots[selected].used = 1;
    for (int x = 0; x < 2; x++) begin
      if (start_write[x]) begin
        slots[x].state = 1;
        slots[x].good  = 0;
        slots[x].used  = 0;
      end
      if (complete[x][0]) begin
        slots[x].state = 2;
        slots[x].good  = complete[x][1];
      end
    end

    // register write, then the counter events of the cycle
    if (write_done) apply_write(cycle, write_addr, write_data);
    apply_events(cycle);
  endfunction

  // predicted output word of a cycle, 0 when tx_valid is low
  function bit tx_word(longint cycle, output wv_pf_tx_expect_t word);
    if (!expected.exists(cycle)) return 0;
    word = expected[cycle];
    return 1;
  endfunction

  function wv_pf_pass find_pass(int id);
    for (int i = finished.size() - 1; i >= 0; i--) if (finished[i].id == id) return finished[i];
    return null;
  endfunction

  function string describe_pass(int id);
    wv_pf_pass pass = find_pass(id);
    return pass == null ? $sformatf("pass %0d", id) : pass.describe();
  endfunction

  function bit busy(longint cycle);
    return rx[CALO].running != null || rx[TRACK].running != null || waiting.size() > 0 ||
        deciding.size() > 0 || last_expected >= cycle;
  endfunction
endclass
