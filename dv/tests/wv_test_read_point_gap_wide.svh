// read_point_gap with the other lanes at skews 0 and 1, so the read-point lane moves from skew 7 to
// 8 and the lanes at skew 0 end at read delay 9
class wv_test_read_point_gap_wide extends wv_test_read_point_gap;
  function new(string name = "read_point_gap_wide");
    super.new(name);
    skews = '{1, 7, 0, 1, 0, 0, 1, 0};
  endfunction
endclass

initial begin
  static wv_test_read_point_gap_wide test = new();
  tests.push_back(test);
end
