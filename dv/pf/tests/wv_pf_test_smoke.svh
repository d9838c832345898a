class wv_pf_test_smoke extends wv_pf_test;

  function new();
    super.new("smoke");
  endfunction

  virtual task body();
    bit [31:0] value;
    env.read_reg(REG_ID, value);
    env.read_reg(REG_BUILD, value);
    env.read_reg(REG_STATUS, value);
    env.start_traffic();
    env.wait_cycles(WORDS * 300);
    env.drain();
    env.check_counters();
    check(env.model.stat("passes") >= 290, $sformatf(
          "smoke: %0d passes, expected at least 290", env.model.stat("passes")));
    check(env.model.stat("track frame missing") == 0, $sformatf(
          "smoke: %0d passes without a track frame", env.model.stat("track frame missing")));
    check(env.model.stat("photons") > 0 && env.model.stat("neutral hadrons") > 0 && env.model.stat(
          "electrons") > 0 && env.model.stat("charged hadrons") > 0 && env.model.stat("pile-up"
          ) > 0, "smoke: a candidate type never occurred");
  endtask

endclass

initial begin
  static wv_pf_test_smoke test = new();
  tests.push_back(test);
end
