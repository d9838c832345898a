// bench environment
class wv_bdt_env;
  virtual wv_bdt_dv_if vif;
  int trees;
  int depth;
  wv_bdt_random rng;
  wv_bdt_random noise;
  wv_bdt_stim stim;
  wv_bdt_model model;
  wv_bdt_lane_tx lane;
  wv_bdt_apb_host apb;
  wv_bdt_tx_checker tx_checker;

  // reset cycles of the block
  bit reset_low;
  bit reset_request;
  int reset_length;
  longint reset_drop;
  longint release_at;
  longint normal_from;
  int resets;

  function new(virtual wv_bdt_dv_if vif, int trees, int depth, bit [63:0] seed);
    this.vif = vif;
    this.trees = trees;
    this.depth = depth;
    rng = new(seed);
    noise = new(seed ^ 64'hA5A5_0F0F_3C3C_9696);
    stim = new(rng);
    model = new(trees, depth);
    lane = new(rng, stim);
    apb = new(vif, model, noise);
    tx_checker = new(vif, model);
    reset_low = 1;
    reset_request = 0;
    reset_drop = 0;
    release_at = 4;
    normal_from = release_at + 2;
    resets = 0;
  endfunction

  function longint now();
    return vif.cycle;
  endfunction

  // tests run after the rising edge, so a request made in cycle n is driven in cycle n
  task wait_cycles(int count);
    repeat (count) begin
      @(posedge vif.clk);
      #1;
    end
  endtask

  task wait_until(longint cycle);
    if (now() > cycle) check(0, $sformatf("bench: wait for cycle %0d, already at %0d", cycle, now()));
    while (now() < cycle) wait_cycles(1);
  endtask

  task run();
    forever begin
      @(negedge vif.clk);
      step(vif.cycle);
    end
  endtask

  // outputs checked, inputs driven, model stepped
  function void step(longint cycle);
    bit outputs_normal = cycle >= normal_from;
    bit cycle_normal;
    wv_bdt_word_t word;
    tx_checker.sample(cycle, outputs_normal);
    if (reset_request && !reset_low) begin
      reset_low = 1;
      reset_request = 0;
      reset_drop = cycle;
      release_at = cycle + reset_length;
      normal_from = release_at + 2;
      resets++;
    end
    cycle_normal = !reset_low && cycle >= normal_from;
    apb.step(cycle, outputs_normal, cycle_normal, normal_from);
    word = lane.next();
    vif.rx_valid = word.valid;
    vif.rx_data = word.valid ? word.data : noise.next64();
    vif.rx_sideband = word.valid ? word.sideband : 4'(noise.next64());
    if (reset_low && cycle == reset_drop) vif.rst_n = 1'b0;
    if (reset_low && cycle == release_at) begin
      vif.rst_n = 1'b1;
      reset_low = 0;
    end
    model.update(cycle, cycle_normal, word, apb.write_done, apb.done_addr, apb.done_data);
  endfunction

  task start();
    check(crc_self_test(), "bench: CRC engine fails its check value");
    wait_until(normal_from);
  endtask

  // returns in the first cycle after the block has left reset
  task reset_dut(int cycles = 4);
    reset_length = cycles < 1 ? 1 : cycles;
    reset_request = 1;
    wait_cycles(1);
    wait_until(normal_from);
  endtask

  // apb transfers
  task wait_done(wv_bdt_apb_request request);
    while (!request.done) wait_cycles(1);
  endtask

  task write(bit [15:0] addr, bit [31:0] data, output wv_bdt_apb_result_t result);
    wv_bdt_apb_request request = apb.start(1, addr, data);
    wait_done(request);
    result = request.result;
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output wv_bdt_apb_result_t result);
    wv_bdt_apb_request request = apb.start(0, addr, '0);
    wait_done(request);
    result = request.result;
    data = result.rdata;
  endtask

  task write_reg(bit [15:0] addr, bit [31:0] data);
    wv_bdt_apb_result_t result;
    write(addr, data, result);
  endtask

  task read_reg(bit [15:0] addr, output bit [31:0] data);
    wv_bdt_apb_result_t result;
    read(addr, data, result);
  endtask

  // model writes and commit
  task write_forest(wv_bdt_forest forest);
    for (int c = 0; c < CLASSES; c++) begin
      for (int t = 0; t < trees; t++) begin
        for (int n = 0; n < forest.nodes(); n++) write_reg(node_address(c, t, n), forest.node_word(c, t, n));
        for (int j = 0; j < forest.leaves(); j++) write_reg(leaf_address(c, t, j), forest.leaf_word(c, t, j));
      end
      write_reg(bias_address(c), {16'h0, forest.bias[c]});
    end
  endtask

  task commit(output wv_bdt_apb_result_t result);
    write(REG_CTRL, CTRL_COMMIT, result);
  endtask

  task configure(wv_bdt_forest forest);
    wv_bdt_apb_result_t result;
    write_forest(forest);
    commit(result);
  endtask

  function wv_bdt_forest random_forest();
    return stim.random_forest(trees, depth);
  endfunction

  task set_scoring(int jet_thr, int eg_thr, int jet_shift, int eg_shift);
    write_reg(REG_JET_PASS_THR, jet_thr & 32'h3_FFFF);
    write_reg(REG_EG_PASS_THR, eg_thr & 32'h3_FFFF);
    write_reg(REG_JET_SHIFT, jet_shift);
    write_reg(REG_EG_SHIFT, eg_shift);
  endtask

  // one read of every counter
  task check_counters();
    bit [31:0] value;
    for (int counter = 0; counter < COUNTERS; counter++) read_reg(counter_address(counter), value);
  endtask

  // lane traffic
  function void start_traffic(int gap_low = 0, int gap_high = 0, int fault_percent = 0,
                             int junk_percent = 0);
    lane.gap_low = gap_low;
    lane.gap_high = gap_high;
    lane.fault_percent = fault_percent;
    lane.junk_percent = junk_percent;
    lane.traffic = 1;
  endfunction

  function void stop_traffic();
    lane.traffic = 0;
  endfunction

  task drain();
    stop_traffic();
    while (lane.queued() > 0 || !apb.idle()) wait_cycles(1);
    while (model.busy(now())) wait_cycles(1);
    wait_cycles(2);
  endtask

  task finish();
    drain();
    check(model.expected.size() == 0, $sformatf(
          "%0d predicted words were never checked", model.expected.size()));
  endtask

  function void report();
    string line = "";
    foreach (model.stats[what]) line = {line, $sformatf(" %s %0d,", what, model.stats[what])};
    note($sformatf(
         "tx words %0d, frames %0d, APB transfers %0d (%0d waited, up to %0d cycles), resets %0d",
         tx_checker.words_checked, tx_checker.frames_checked, apb.transfers, apb.waited,
         apb.longest_wait, resets));
    note($sformatf("model:%s", line));
  endfunction
endclass
