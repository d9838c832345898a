class wv_bdt_test_unconfigured extends wv_bdt_test;

  function new();
    super.new("unconfigured");
  endfunction

  virtual task body();
    bit [31:0] value;
    wv_bdt_forest forest = env.random_forest();
    env.read_reg(REG_STATUS, value);
    env.start_traffic(0, 2, 10);
    env.wait_cycles(WORDS * 12);
    env.set_scoring(0, 0, 4, 4);
    env.configure(forest);
    repeat (4) env.read_reg(REG_STATUS, value);
    env.wait_cycles(WORDS * 12);

    env.reset_dut(3);
    env.read_reg(REG_STATUS, value);
    env.wait_cycles(WORDS * 12);
    env.set_scoring(-100, 100, 2, 3);
    env.configure(forest);
    repeat (4) env.read_reg(REG_STATUS, value);
    env.wait_cycles(WORDS * 12);
    env.drain();
    env.check_counters();
    check(env.model.stat("unconfigured") >= 20 && env.model.stat("scored") >= 10, $sformatf(
          "unconfigured: %0d unconfigured and %0d scored frames, expected 20 and 10",
          env.model.stat("unconfigured"), env.model.stat("scored")));
  endtask

endclass

initial begin
  static wv_bdt_test_unconfigured test = new();
  tests.push_back(test);
end
