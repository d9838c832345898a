// what one input lane does wrong in one tick; -1 means no change, and a skew other than -1000 is
// the lane's new static delay from this frame on
class wv_lane_fault;
  int flip_word = -1;
  int flip_bit = -1;
  int lane_id = -1;
  int index_word = -1;
  int index_value = -1;
  int tick_offset = 0;
  bit dead = 0;
  int delay = 0;
  int gap_word = -1;
  int gap_cycles = 0;
  int skew = -1000;
  int drop_word = -1;
  int repeat_word = -1;
  int last_word = WORDS - 1;
  int extra_words[$];
  int extra_bits[$];

  // a bit error after the CRC: bits 0 to 63 of the data word, 64 to 67 of the sideband nibble
  static function wv_lane_fault bit_error(int word, int bit_position);
    wv_lane_fault fault = new();
    fault.flip_word = word;
    fault.flip_bit  = bit_position;
    return fault;
  endfunction

  // a further bit error in the same frame
  function void add_bit_error(int word, int bit_position);
    extra_words.push_back(word);
    extra_bits.push_back(bit_position);
  endfunction

  function bit crc_error();
    return flip_word >= 0 && flip_bit >= 0 || extra_words.size() > 0;
  endfunction

  function bit framing_error();
    return lane_id >= 0 || index_word >= 0 || drop_word >= 0 || repeat_word >= 0 ||
        last_word < WORDS - 1;
  endfunction

  function bit timing_fault();
    return dead || delay != 0 || (gap_word >= 0 && gap_cycles > 0) || skew != -1000;
  endfunction
endclass

// one tick of input, queued by a test
class wv_stim;
  wv_towers towers;
  wv_lane_fault fault[LANES];
  bit [11:0] flags;
  bit tick_given;
  bit [15:0] tick;
  int delay;
  bit sent;
  wv_slot slot;

  function new(wv_towers towers = null);
    this.towers = towers;
    flags = '0;
    tick_given = 0;
    delay = 0;
    sent = 0;
  endfunction
endclass

// one tick as the aligner reads it, and the frame it must produce
class wv_slot;
  int index;
  bit [15:0] tick;
  longint t_cycle;
  int stretch;
  wv_towers towers;
  bit [7:0] lane_fail;
  bit [7:0] out_of_sync;
  bit adopted;
  bit stretched;
  bit moved;
  bit [7:0] crc_event;
  bit [7:0] framing_event;
  bit [7:0] slip_event;
  bit [7:0] skew_event;
  bit stretch_event;
  bit finished;
  int stimulus;
  longint word0[LANES];
  longint word15[LANES];
  int delay[LANES];
  longint last_delivered;
  int fastest_delay;
  bit received;
  bit dropped;
  longint arrival;
  wv_tick_result expected;
  wv_frame actual;

  function bit has_events();
    return (crc_event | framing_event | slip_event | skew_event) != 0 || adopted || stretch_event;
  endfunction
endclass
