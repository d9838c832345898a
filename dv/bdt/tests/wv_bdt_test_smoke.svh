class wv_bdt_test_smoke extends wv_bdt_test;

  function new();
    super.new("smoke");
  endfunction

  virtual task body();
    bit [31:0] value;
    env.read_reg(REG_ID, value);
    env.read_reg(REG_BUILD, value);
    env.set_scoring(0, 0, 5, 5);
    env.configure(env.random_forest());
    env.start_traffic();
    env.wait_cycles(WORDS * 40);
    env.drain();
    env.check_counters();
    check(env.model.stat("scored") >= 40, $sformatf(
          "smoke: %0d frames scored, expected at least 40", env.model.stat("scored")));
  endtask

endclass

initial begin
  static wv_bdt_test_smoke test = new();
  tests.push_back(test);
end
