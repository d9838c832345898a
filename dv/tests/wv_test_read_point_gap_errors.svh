// read_point_gap_wide with a CRC error in every tenth frame of the gapped lane, starting in each
// round at another frame: T, T + 1, T + 2 (the first frame read after the return) and T + 6. The
// lane returns at the first decision at which a good frame of it is ready, and afterwards each
// failed frame costs that tick only.
class wv_test_read_point_gap_errors extends wv_test_read_point_gap_wide;
  int error_starts[4] = '{0, 1, 2, 6};

  function new();
    super.new("read_point_gap_errors");
    first_errors.delete();
    foreach (error_starts[i]) first_errors.push_back(error_starts[i]);
  endfunction
endclass

initial begin
  static wv_test_read_point_gap_errors test = new();
  tests.push_back(test);
end
