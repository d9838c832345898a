// kinds of injected input errors
typedef enum int {
  FAULT_NONE,
  FAULT_CRC,
  FAULT_INDEX_WORD0,
  FAULT_INDEX_WORD1,
  FAULT_INDEX_OTHER,
  FAULT_HOLE,
  FAULT_GAP,
  FAULT_EARLY_NEXT,
  FAULT_LANE_ID,
  FAULT_STRAYS,
  FAULT_KINDS
} wv_bdt_fault_kind_e;

// fault of one frame, -1 where a field is not used
class wv_bdt_fault;
  wv_bdt_fault_kind_e kind = FAULT_NONE;
  // a payload bit 0 to 59, or 64 to 67 for the sideband nibble, flipped after the CRC
  int flip_word = -1;
  int flip_bit = -1;
  // a bit of the word index flipped after the CRC
  int index_word = -1;
  int index_bit = -1;
  // rx_valid low in the slot of the word, later words in their own slots
  int hole_word = -1;
  // idle cycles after the word, later words delayed
  int gap_word = -1;
  int gap_cycles = 0;
  // word left out, later words a cycle earlier
  int drop_word = -1;
  // lane ID sent in word 4, CRC correct
  int lane_id = -1;
  // words with index 15 right after word 15, which cannot start a frame
  int strays = 0;

  function string describe();
    case (kind)
      FAULT_NONE: return "none";
      FAULT_CRC: return $sformatf("bit %0d of word %0d flipped", flip_bit, flip_word);
      FAULT_INDEX_WORD0, FAULT_INDEX_WORD1, FAULT_INDEX_OTHER:
      return $sformatf("index bit %0d of word %0d flipped", index_bit, index_word);
      FAULT_HOLE: return $sformatf("word %0d missing, rx_valid low", hole_word);
      FAULT_GAP: return $sformatf("%0d idle cycles after word %0d", gap_cycles, gap_word);
      FAULT_EARLY_NEXT: return $sformatf("word %0d dropped, next frame early", drop_word);
      FAULT_LANE_ID: return $sformatf("lane ID %0d", lane_id);
      default: return $sformatf("%0d strays after the frame", strays);
    endcase
  endfunction
endclass

// random frames, faults and forests
class wv_bdt_stim;
  wv_bdt_random rng;
  bit [15:0] tick;
  bit [3:0] lane_id;
  int valid_percent;

  function new(wv_bdt_random rng);
    this.rng = rng;
    tick = 16'(rng.next64());
    lane_id = RX_LANE_ID_RESET;
    valid_percent = 80;
  endfunction

  function bit [59:0] random_jet();
    bit [59:0] payload = 60'(rng.next64());
    payload[20:0] = rng.chance(3) ? 21'h1F_FFFF : 21'(rng.magnitude(21));
    payload[29] = rng.chance(15);
    payload[30] = rng.chance(valid_percent);
    return payload;
  endfunction

  function bit [59:0] random_eg();
    bit [59:0] payload = 60'(rng.next64());
    bit [19:0] g = rng.chance(3) ? 20'hF_FFFF : 20'(rng.magnitude(20));
    bit [19:0] f3;
    case (rng.below(10))
      0: g = 0;
      1: f3 = 0;
      2, 3, 4: f3 = 20'(rng.magnitude(20));
      default: f3 = 20'(rng.below(32'(g) + 1));
    endcase
    if (g == 0) f3 = 20'(rng.magnitude(20));
    payload[19:0] = g;
    payload[39:20] = f3;
    payload[48] = rng.chance(15);
    payload[50] = rng.chance(valid_percent);
    return payload;
  endfunction

  function wv_bdt_frame random_candidates();
    wv_bdt_frame frame = new();
    for (int w = 0; w < WORDS; w++) begin
      frame.data[w] = {4'(w), (w < JETS) ? random_jet() : random_eg()};
      frame.sideband[w] = 4'(rng.next64());
    end
    frame.set_sums(rng.chance(3) ? 23'h7F_FFFF : 23'(rng.magnitude(23)),
                   23'(rng.magnitude(23)), rng.chance(3) ? 26'h3FF_FFFF : 26'(rng.magnitude(26)));
    return frame;
  endfunction

  function wv_bdt_frame random_frame();
    wv_bdt_frame frame = random_candidates();
    frame.set_tick(tick);
    tick++;
    frame.sideband[4] = lane_id;
    frame.set_flags(12'(rng.next64()));
    frame.seal();
    return frame;
  endfunction

  function wv_bdt_fault make_fault(wv_bdt_fault_kind_e kind);
    wv_bdt_fault fault = new();
    fault.kind = kind;
    case (kind)
      FAULT_CRC: begin
        fault.flip_word = rng.below(WORDS);
        fault.flip_bit  = rng.chance(20) ? rng.range(64, 67) : rng.below(60);
      end
      FAULT_INDEX_WORD0, FAULT_INDEX_WORD1, FAULT_INDEX_OTHER: begin
        fault.index_word = kind == FAULT_INDEX_WORD0 ? 0 : kind == FAULT_INDEX_WORD1 ? 1 :
            rng.range(2, WORDS - 1);
        fault.index_bit = rng.below(4);
      end
      FAULT_HOLE: fault.hole_word = rng.below(WORDS);
      FAULT_GAP: begin
        fault.gap_word = rng.below(WORDS - 1);
        fault.gap_cycles = rng.range(1, 20);
      end
      FAULT_EARLY_NEXT: fault.drop_word = rng.below(WORDS);
      FAULT_LANE_ID: fault.lane_id = 4'(lane_id + rng.range(1, 15));
      FAULT_STRAYS: fault.strays = rng.range(1, 15);
      default: ;
    endcase
    return fault;
  endfunction

  function wv_bdt_fault random_fault();
    return make_fault(wv_bdt_fault_kind_e'(rng.range(1, FAULT_KINDS - 1)));
  endfunction

  // thresholds are taken from the features of random candidates so that both branches occur
  function wv_bdt_forest random_forest(int trees, int depth);
    wv_bdt_forest forest = new(trees, depth);
    wv_bdt_features_t pool[CLASSES][$];
    for (int i = 0; i < 24; i++) begin
      wv_bdt_frame frame = random_candidates();
      for (int p = 0; p < WORDS; p++) begin
        pool[p/JETS].push_back(candidate_features(p, frame.payload(p), frame.data[0][54:32],
                                                 frame.data[1][54:32], frame.data[2][57:32]));
      end
    end
    for (int c = 0; c < CLASSES; c++) begin
      for (int t = 0; t < trees; t++) begin
        for (int n = 0; n < forest.nodes(); n++) begin
          bit [2:0] index = 3'(rng.below(FEATURES));
          int value = pool[c][rng.below(pool[c].size())][index] + rng.range(-1, 1);
          if (rng.chance(3)) value = rng.chance(50) ? 0 : 'hFFF;
          if (value < 0) value = 0;
          if (value > 'hFFF) value = 'hFFF;
          forest.set_node(c, t, n, index, 12'(value));
        end
        for (int j = 0; j < forest.leaves(); j++) forest.set_leaf(c, t, j, 12'(rng.next64()));
      end
      forest.set_bias(c, rng.chance(70) ? 16'(rng.range(-2048, 2047)) : 16'(rng.next64()));
    end
    return forest;
  endfunction
endclass
