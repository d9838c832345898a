// the stress of rx_stress with many frames that lose a word, repeat a word or are cut short, some of
// them followed by a frame at another skew, which can be earlier, on any lane, the read-point lane
// included
class wv_test_rx_words extends wv_test_rx_stress;
  function new();
    super.new("rx_words");
    fault_kinds = 11;
    word_percent = 50;
    word_moves = 1;
    shift_percent = 1;
    return_ticks = 3;
    status_poll = 1;
  endfunction
endclass

initial begin
  static wv_test_rx_words test = new();
  tests.push_back(test);
end
