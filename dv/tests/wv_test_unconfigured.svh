class wv_test_unconfigured extends wv_test;

  function new();
    super.new("unconfigured");
  endfunction

  task check_configured(bit expected);
    bit [31:0] value;
    env.read_reg("STATUS", value);
    check(value[25] == expected, $sformatf(
          "STATUS.CONFIGURED %0d, expected %0d", value[25], expected));
    check(value[23:16] == 8'(expected), $sformatf(
          "STATUS epoch %0d, expected %0d", value[23:16], expected));
  endtask

  virtual task body();
    wv_coef_set set = new();
    wv_apb_result_t result;

    // no commit since reset: zero towers, configured clear, flag set
    check_configured(0);
    env.write_reg("JET_THR", 0);
    env.write_reg("EG_THR", 0);
    env.write_reg("EM_CUT", 0);
    env.fill = env.FILL_RANDOM;
    env.start_traffic(16'hFFFE);
    env.wait_cycles(16 * 8);
    check_configured(0);

    // staging writes alone change nothing
    set.fill_physical(env.rng);
    env.write_coefficients(set);
    env.wait_cycles(16 * 2);
    check_configured(0);

    env.commit(result);
    env.wait_cycles(16 * 3);
    check_configured(1);
    env.wait_cycles(16 * 3);
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_unconfigured test = new();
  tests.push_back(test);
end
