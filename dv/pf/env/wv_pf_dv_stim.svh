// kinds of injected lane errors
typedef enum int {
  FAULT_NONE,
  FAULT_CRC,
  FAULT_HOLE,
  FAULT_GAP,
  FAULT_INDEX,
  FAULT_LANE_ID,
  FAULT_EARLY_NEXT,
  FAULT_STRAYS,
  FAULT_BACK_DATED,
  FAULT_KINDS
} wv_pf_fault_kind_e;

// error of one frame on its lane, -1 where a field is not used
class wv_pf_fault;
  wv_pf_fault_kind_e kind = FAULT_NONE;
  // payload bit 0 to 59, or sideband bit 64 to 67, flipped after the CRC
  int flip_word = -1;
  int flip_bit = -1;
  // a bit of the word index flipped after the CRC
  int index_word = -1;
  int index_bit = -1;
  // valid low in the word's slot
  int hole_word = -1;
  // idle cycles after the word
  int gap_word = -1;
  int gap_cycles = 0;
  // word left out, later words a cycle early
  int drop_word = -1;
  // lane ID sent in word 4, CRC correct
  int lane_id = -1;
  // words with index 15 after word 15
  int strays = 0;
  // valid low in the slots of words 0 to first - 1, so the frame starts back-dated
  int first = 0;

  function string describe();
    case (kind)
      FAULT_NONE: return "none";
      FAULT_CRC: return $sformatf("bit %0d of word %0d flipped", flip_bit, flip_word);
      FAULT_HOLE: return $sformatf("word %0d missing", hole_word);
      FAULT_GAP: return $sformatf("%0d idle cycles after word %0d", gap_cycles, gap_word);
      FAULT_INDEX: return $sformatf("index bit %0d of word %0d flipped", index_bit, index_word);
      FAULT_LANE_ID: return $sformatf("lane ID %0d", lane_id);
      FAULT_EARLY_NEXT: return $sformatf("word %0d left out", drop_word);
      FAULT_BACK_DATED: return $sformatf("words 0 to %0d missing", first - 1);
      default: return $sformatf("%0d strays after the frame", strays);
    endcase
  endfunction
endclass

// the calo frame and track frame of one tick
class wv_pf_pair;
  wv_pf_frame calo;
  wv_pf_frame track;
  bit [15:0] tick;
endclass

// random frames and faults
class wv_pf_stim;
  wv_pf_random rng;
  bit [15:0] tick;
  bit [3:0] calo_lane_id;
  bit [3:0] track_lane_id;
  int valid_percent;
  int track_valid_percent;
  int vertex_percent;
  int realistic_percent;
  int upstream_percent;
  int near_percent;

  function new(wv_pf_random rng);
    this.rng = rng;
    tick = 16'(rng.next64());
    calo_lane_id = CALO_LANE_ID_RESET;
    track_lane_id = TRACK_LANE_ID_RESET;
    valid_percent = 80;
    track_valid_percent = 85;
    vertex_percent = 90;
    realistic_percent = 60;
    upstream_percent = 2;
    near_percent = 60;
  endfunction

  // calo objects

  function bit [59:0] jet_payload(int unsigned energy, int row, int column, bit valid);
    bit [59:0] payload = 60'(rng.next64());
    payload[20:0] = 21'(energy);
    payload[24:21] = 4'(row);
    payload[28:25] = 4'(column);
    payload[30] = valid;
    return payload;
  endfunction

  function bit [59:0] cluster_payload(int unsigned energy, int row, int column, bit valid);
    bit [59:0] payload = 60'(rng.next64());
    payload[19:0] = 20'(energy);
    payload[43:40] = 4'(row);
    payload[47:44] = 4'(column);
    payload[50] = valid;
    return payload;
  endfunction

  function wv_pf_frame calo_frame(bit [15:0] tick_number, bit realistic);
    wv_pf_frame frame = new();
    bit [11:0] flags = 12'(rng.next64());
    int row = rng.below(16);
    int column = rng.below(16);
    for (int k = 0; k < JETS; k++) begin
      int unsigned energy;
      if (realistic) begin
        energy = rng.chance(70) ? rng.range(20, 3000) : rng.range(0, 400000);
        row = rng.chance(50) ? rng.below(16) : (row + rng.range(0, 3)) % 16;
        column = rng.chance(50) ? rng.below(16) : (column + rng.range(0, 3)) % 16;
      end else begin
        energy = rng.chance(4) ? 21'h1F_FFFF : rng.magnitude(21);
        row = rng.below(16);
        column = rng.below(16);
      end
      frame.data[k][59:0] = jet_payload(energy, row, column, rng.chance(valid_percent));
    end
    for (int k = 0; k < CLUSTERS; k++) begin
      int unsigned energy;
      if (realistic) begin
        int jet = rng.below(JETS);
        energy = rng.chance(70) ? rng.range(2, 1500) : rng.range(0, 200000);
        if (rng.chance(60)) begin
          row = (frame.data[jet][24:21] + rng.range(-2, 2)) & 15;
          column = (frame.data[jet][28:25] + rng.range(-2, 2)) & 15;
        end else begin
          row = rng.below(16);
          column = rng.below(16);
        end
      end else begin
        energy = rng.chance(4) ? 20'hF_FFFF : rng.magnitude(20);
        row = rng.below(16);
        column = rng.below(16);
      end
      frame.data[JETS+k][59:0] = cluster_payload(energy, row, column, rng.chance(valid_percent));
    end
    flags[5] = rng.chance(upstream_percent);
    frame.set_tick(tick_number);
    frame.set_lane_id(calo_lane_id);
    for (int w = 0; w < WORDS; w++) if (w > 4) frame.sideband[w] = 4'(rng.next64());
    frame.set_flags(flags);
    frame.seal();
    return frame;
  endfunction

  // tracks

  function int clamp_position(int value);
    return value < 0 ? 0 : value > 63 ? 63 : value;
  endfunction

  function wv_pf_track_t random_track(wv_pf_frame calo, int vertex_z, bit realistic);
    wv_pf_track_t track;
    int i = rng.below(OBJECTS);
    wv_pf_object_t object = decode_object(i, calo.data[i][59:0], 0);
    track.valid   = rng.chance(track_valid_percent);
    track.charge  = rng.chance(50);
    track.quality = rng.chance(70) ? rng.range(1, 7) : rng.below(8);
    if (rng.chance(near_percent)) begin
      int spread = rng.chance(50) ? 2 : 8;
      track.eta = clamp_position(object.eta + rng.range(-spread, spread));
      track.phi = clamp_position(object.phi + rng.range(-spread, spread));
    end else begin
      track.eta = rng.below(64);
      track.phi = rng.below(64);
    end
    if (realistic) begin
      int unsigned top = object.energy / 2 + 2;
      track.pt = rng.chance(80) ? rng.range(1, top > 3000 ? 3000 : top) : rng.range(0, 1100);
      track.z0 = rng.chance(75) ? vertex_z + rng.range(-40, 40) : rng.range(-512, 511);
      if (track.z0 > 511) track.z0 -= 1024;
      if (track.z0 < -512) track.z0 += 1024;
    end else begin
      track.pt = rng.chance(4) ? 16'hFFFF : rng.magnitude(16);
      track.z0 = rng.range(-512, 511);
    end
    return track;
  endfunction

  function wv_pf_frame track_frame(bit [15:0] tick_number, wv_pf_frame calo, bit realistic);
    wv_pf_frame frame = new();
    int vertex_z = rng.range(-512, 511);
    for (int j = 0; j < TRACKS; j++) begin
      bit [59:0] payload = encode_track(random_track(calo, vertex_z, realistic));
      payload[59:43] = 17'(rng.next64());
      frame.data[j][59:0] = payload;
      frame.sideband[j] = 4'(rng.next64());
    end
    frame.data[0][52:43] = 10'(vertex_z);
    frame.data[0][53] = rng.chance(vertex_percent);
    frame.set_tick(tick_number);
    frame.set_lane_id(track_lane_id);
    frame.seal();
    return frame;
  endfunction

  function wv_pf_pair next_pair();
    wv_pf_pair pair = new();
    bit realistic = rng.chance(realistic_percent);
    pair.tick  = tick++;
    pair.calo  = calo_frame(pair.tick, realistic);
    pair.track = track_frame(pair.tick, pair.calo, realistic);
    return pair;
  endfunction

  // faults

  function wv_pf_fault make_fault(wv_pf_fault_kind_e kind, int lane);
    wv_pf_fault fault = new();
    fault.kind = kind;
    case (kind)
      FAULT_CRC: begin
        fault.flip_word = rng.below(WORDS);
        fault.flip_bit  = rng.chance(20) ? rng.range(64, 67) : rng.below(60);
      end
      FAULT_HOLE: fault.hole_word = rng.below(WORDS);
      FAULT_GAP: begin
        fault.gap_word   = rng.below(WORDS - 1);
        fault.gap_cycles = rng.range(1, 12);
      end
      FAULT_INDEX: begin
        fault.index_word = rng.chance(30) ? rng.below(2) : rng.below(WORDS);
        fault.index_bit  = rng.below(4);
      end
      FAULT_LANE_ID: begin
        fault.lane_id = 4'((lane == CALO ? calo_lane_id : track_lane_id) + rng.range(1, 15));
      end
      FAULT_EARLY_NEXT: fault.drop_word = rng.below(WORDS);
      FAULT_STRAYS: fault.strays = rng.range(1, 15);
      FAULT_BACK_DATED: fault.first = rng.range(1, WORDS - 1);
      default: ;
    endcase
    return fault;
  endfunction

  function wv_pf_fault random_fault(int lane);
    return make_fault(wv_pf_fault_kind_e'(rng.range(1, FAULT_KINDS - 1)), lane);
  endfunction
endclass
