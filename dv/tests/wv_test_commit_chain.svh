// back-to-back commits from the end of one run into the next, each completing in the copy cycle of
// the one before
class wv_test_commit_chain extends wv_test_commit_restart;

  function new();
    super.new();
    name = "commit_chain";
  endfunction

  virtual task body();
    start();
    for (int i = 0; i < 4; i++) commit_stream(env.rng.range(20, 40));
    env.check_counters();
  endtask

endclass

initial begin
  static wv_test_commit_chain test = new();
  tests.push_back(test);
end
