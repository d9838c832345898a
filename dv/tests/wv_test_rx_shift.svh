// the stress of rx_stress with the read-point lane delayed or moved to another skew, and lane
// enables toggled often, on several lanes, for a few cycles only, and on the read-point lane
class wv_test_rx_shift extends wv_test_rx_stress;
  function new();
    super.new("rx_shift");
    fault_kinds = 11;
    shift_percent = 3;
    toggle_low = 4;
    toggle_high = 16;
    toggle_lanes = 3;
    short_percent = 30;
    point_percent = 50;
    return_ticks = 3;
    status_poll = 1;
  endfunction
endclass

initial begin
  static wv_test_rx_shift test = new();
  tests.push_back(test);
end
