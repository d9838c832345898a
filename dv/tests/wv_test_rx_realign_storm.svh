// the stress of rx_stress with CTRL.REALIGN written while faults play, some of them with lanes
// disabled, and faults on several lanes in one tick
class wv_test_rx_realign_storm extends wv_test_rx_stress;
  function new();
    super.new("rx_realign_storm");
    fault_kinds = 11;
    burst_percent = 1;
    toggle_low = 6;
    toggle_high = 24;
    toggle_lanes = 2;
    realign_percent = 50;
    return_ticks = 3;
    status_poll = 1;
  endfunction
endclass

initial begin
  static wv_test_rx_realign_storm test = new();
  tests.push_back(test);
end
