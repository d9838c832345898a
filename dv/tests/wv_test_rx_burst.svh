// the stress of rx_stress with faults on several lanes in one tick, two faults in one frame, and
// delays and long gaps at the end of a frame
class wv_test_rx_burst extends wv_test_rx_stress;
  function new();
    super.new("rx_burst");
    fault_kinds = 11;
    burst_percent = 3;
    double_percent = 25;
    return_ticks = 3;
    status_poll = 1;
  endfunction
endclass

initial begin
  static wv_test_rx_burst test = new();
  tests.push_back(test);
end
