// the trigger processor's environment on its lanes and APB, and the classifier's side: the
// reference model, APB requester and tx checker of the classifier bench, the bench's own model, and
// the check of every classifier frame against the trigger processor's frame
class wv_chain_env;
  wv_env trigger;
  virtual wv_bdt_dv_if vif;
  wv_chain_model model;
  wv_bdt_dv_pkg::wv_bdt_model reference;
  wv_bdt_dv_pkg::wv_bdt_apb_host apb;
  wv_bdt_dv_pkg::wv_bdt_tx_checker tx_checker;
  wv_bdt_dv_pkg::wv_bdt_random noise;
  int trees;
  int depth;
  int forwarded_checked;
  longint scheduled_cycle[$];
  wv_bdt_dv_pkg::wv_bdt_apb_request scheduled[$];

  function new(wv_env trigger, virtual wv_bdt_dv_if vif, int trees, int depth, bit [63:0] seed);
    this.trigger = trigger;
    this.vif = vif;
    this.trees = trees;
    this.depth = depth;
    model = new(trees, depth);
    reference = new(trees, depth);
    noise = new(seed ^ 64'h0B0D_7A11_5EED_0001);
    apb = new(vif, reference, noise);
    tx_checker = new(vif, reference);
  endfunction

  function longint now();
    return vif.cycle;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      step(vif.cycle);
    end
  endtask

  // the first cycle after the block has left reset, which the trigger processor's environment times
  function longint normal_from();
    return trigger.reset_release + 2;
  endfunction

  // outputs of the cycle first, then the requester's inputs, then both models see the cycle
  function void step(longint cycle);
    bit normal = vif.rst_n === 1'b1 && cycle >= normal_from();
    wv_bdt_dv_pkg::wv_bdt_word_t word;
    tx_checker.sample(cycle, normal);
    if (normal) model.tx_step(cycle, vif.tx_valid, vif.tx_data, vif.tx_sideband);
    while (scheduled.size() > 0 && scheduled_cycle[0] <= cycle) begin
      apb.queue.push_back(scheduled.pop_front());
      void'(scheduled_cycle.pop_front());
    end
    apb.step(cycle, normal, normal, normal_from());
    word.valid = vif.rx_valid === 1'b1;
    word.data = vif.rx_data;
    word.sideband = vif.rx_sideband;
    reference.update(cycle, normal, word, apb.write_done, apb.done_addr, apb.done_data);
    if (normal) begin
      model.rx_step(cycle, word.valid, word.data, word.sideband);
      if (apb.write_done) model.write_effect(apb.done_addr, apb.done_data, cycle);
    end
    while (model.finished.size() > 0) check_forwarded(model.finished.pop_front());
  endfunction

  // the trigger processor's frame that the reference model expects for this arrival
  function wv_slot trigger_slot(longint arrival);
    for (int i = trigger.model.done.size() - 1; i >= 0; i--) begin
      if (trigger.model.done[i].received && trigger.model.done[i].arrival == arrival)
        return trigger.model.done[i];
    end
    return null;
  endfunction

  // every field that the classifier forwards, against the trigger processor's reference model
  function void check_forwarded(wv_chain_frame frame);
    wv_slot slot = trigger_slot(frame.s);
    string label = $sformatf("classifier frame of slot %0d", frame.s);
    bit [59:0] mask[WORDS];
    if (slot == null || slot.expected == null) begin
      check(0, $sformatf("%s: no trigger processor frame with word 0 in that cycle", label));
      return;
    end
    foreach (mask[w]) mask[w] = '1;
    for (int w = EG_FIRST_WORD; w < WORDS; w++) mask[w][59:51] = '0;
    for (int w = RESULT_FIRST_WORD; w < EG_FIRST_WORD; w++) mask[w][59:32] = '0;
    for (int w = 0; w < WORDS; w++) begin
      check((frame.actual.data[w][59:0] & mask[w]) == (slot.expected.frame.data[w][59:0] & mask[w]),
            $sformatf(
            "%s word %0d: forwarded payload %015h, trigger processor model %015h",
            label,
            w,
            frame.actual.data[w][59:0] & mask[w],
            slot.expected.frame.data[w][59:0] & mask[w]
            ));
    end
    check(frame.actual.tick() == slot.expected.frame.tick(), $sformatf(
          "%s: tick number %04h, trigger processor model %04h",
          label,
          frame.actual.tick(),
          slot.expected.frame.tick()
          ));
    check(frame.actual.flags() % 32 == slot.expected.frame.flags() % 32, $sformatf(
          "%s: forwarded flags %02h, trigger processor model %02h",
          label,
          frame.actual.flags() % 32,
          slot.expected.frame.flags() % 32
          ));
    forwarded_checked++;
  endfunction

  task wait_cycles(int count);
    repeat (count) @(negedge vif.clk);
  endtask

  // transfers through the requester, checked against the reference model when they complete
  task write(bit [15:0] addr, bit [31:0] data);
    wv_bdt_dv_pkg::wv_bdt_apb_request request = apb.start(1, addr, data);
    while (!request.done) @(negedge vif.clk);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    wv_bdt_dv_pkg::wv_bdt_apb_request request = apb.start(0, addr, '0);
    while (!request.done) @(negedge vif.clk);
    data = request.result.rdata;
  endtask

  // a write whose setup cycle is the given one when the requester is idle then, so that its access
  // cycle is the next; returns the cycle in which it completed
  task write_at(longint setup, bit [15:0] addr, bit [31:0] data, output longint done);
    wv_bdt_dv_pkg::wv_bdt_apb_request request = new();
    request.write = 1;
    request.addr  = addr;
    request.data  = data;
    request.done  = 0;
    check(setup > vif.cycle, $sformatf(
          "write of %04h for cycle %0d planned in cycle %0d", addr, setup, vif.cycle));
    scheduled_cycle.push_back(setup);
    scheduled.push_back(request);
    while (!request.done) @(negedge vif.clk);
    done = request.result.done;
  endtask

  // the trigger processor goes on reading ticks after its lanes stop, so a realign sends it to idle
  // once its last frame has come; then every classifier frame due must come
  task finish();
    longint limit;
    longint last_word;
    trigger.drain();
    trigger.write_reg("CTRL", {23'h0, 1'b1, 8'(trigger.model.lane_enable_at(vif.cycle))});
    limit = vif.cycle + DRAIN_LIMIT;
    last_word = vif.cycle;
    while (vif.cycle < limit && (vif.cycle - last_word < QUIET_CYCLES || model.running != null ||
                                 model.due.size() > 0 || model.out_word >= 0)) begin
      @(negedge vif.clk);
      if (vif.rx_valid !== 1'b0) last_word = vif.cycle;
    end
    while (vif.cycle < limit && reference.busy(vif.cycle)) @(negedge vif.clk);
    check(model.running == null && model.due.size() == 0, $sformatf(
          "classifier frames still due in cycle %0d", vif.cycle));
    wv_bdt_dv_pkg::check(
        reference.expected.size() == 0, $sformatf(
        "%0d words predicted by the reference model were never checked", reference.expected.size()
        ));
  endtask

  // the whole trained forest and its settings into staging, then a commit
  task load_forest(wv_forest forest, bit commit = 1);
    for (int cls = 0; cls < CLASSES; cls++) begin
      for (int t = 0; t < trees; t++) begin
        for (int n = 0; n < (1 << depth) - 1; n++)
        write(node_address(cls, t, n), 32'(forest.weights.node[cls][t][n]));
        for (int j = 0; j < (1 << depth); j++)
        write(leaf_address(cls, t, j), 32'(forest.weights.leaf[cls][t][j]) & 32'hFFF);
      end
    end
    write(BDT_JET_BIAS, 32'(forest.weights.bias[CLASS_JET]) & 32'hFFFF);
    write(BDT_EG_BIAS, 32'(forest.weights.bias[CLASS_EG]) & 32'hFFFF);
    write_settings(forest);
    if (commit) write(BDT_CTRL, 32'h1);
  endtask

  task write_settings(wv_forest forest);
    write(BDT_JET_PASS_THR, 32'(forest.pass_thr[CLASS_JET]) & 32'h3_FFFF);
    write(BDT_EG_PASS_THR, 32'(forest.pass_thr[CLASS_EG]) & 32'h3_FFFF);
    write(BDT_JET_SHIFT, 32'(forest.shift[CLASS_JET]));
    write(BDT_EG_SHIFT, 32'(forest.shift[CLASS_EG]));
  endtask

  // the trigger processor's thresholds that the forest was trained with
  task write_trigger_thresholds(wv_forest forest);
    wv_thresholds thr = new();
    thr.jet = forest.tp_jet_thr;
    thr.eg = forest.tp_eg_thr;
    thr.em_cut = forest.tp_em_cut;
    thr.iso = forest.tp_iso_thr;
    thr.ht = forest.tp_ht_thr;
    trigger.write_thresholds(thr);
  endtask

  // every read is checked against the reference model, so each of these is read once
  task check_registers();
    bit [15:0] names[$] = '{
        BDT_ID,
        BDT_BUILD,
        BDT_STATUS,
        BDT_FRAMES_IN,
        BDT_FRAMES_OUT,
        BDT_CRC_ERR,
        BDT_FRAMING_ERR,
        BDT_STRAYS,
        BDT_LOST_FRAMES,
        BDT_JET_PASSES,
        BDT_EG_PASSES
    };
    foreach (names[i]) begin
      bit [31:0] value;
      read(names[i], value);
    end
  endtask
endclass
