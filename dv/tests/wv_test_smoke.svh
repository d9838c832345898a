class wv_test_smoke extends wv_test;

  function new();
    super.new("smoke");
  endfunction

  virtual task body();
    wv_coef_set set = new();
    wv_apb_result_t result;
    bit [31:0] value;

    env.read_reg("ID", value);
    env.read_reg("BUILD", value);
    env.write_reg("TX_LANE_ID", 32'h5);

    set.fill_physical(env.rng);
    env.write_coefficients(set);
    env.commit(result);

    env.start_traffic(16'hFFF0);
    for (int i = 0; i < 24; i++) begin
      wv_stim stim = new();
      stim.towers = new();
      stim.towers.fill_sparse(env.rng, 900, 16, 32767);
      env.queue(stim);
    end
    env.wait_cycles(16 * 20);
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_smoke test = new();
  tests.push_back(test);
end
