// the classifier's side: the reference model, APB requester and tx checker of the classifier
// bench, stepped with the words on the classifier's pins
class wv_pf_classifier_side;
  virtual wv_bdt_dv_if vif;
  wv_bdt_dv_pkg::wv_bdt_model reference;
  wv_bdt_dv_pkg::wv_bdt_apb_host apb;
  wv_bdt_dv_pkg::wv_bdt_tx_checker tx_checker;
  wv_bdt_dv_pkg::wv_bdt_random noise;
  int trees;
  int depth;

  function new(virtual wv_bdt_dv_if vif, int trees, int depth, bit [63:0] seed);
    this.vif = vif;
    this.trees = trees;
    this.depth = depth;
    reference = new(trees, depth);
    noise = new(seed ^ 64'h0B0D_C1A5_5EED_0002);
    apb = new(vif, reference, noise);
    tx_checker = new(vif, reference);
  endfunction

  // outputs of the cycle first, then the requester's inputs, then the model sees the cycle
  function void step(longint cycle, bit normal, longint normal_from);
    wv_bdt_dv_pkg::wv_bdt_word_t word;
    tx_checker.sample(cycle, normal);
    apb.step(cycle, normal, normal, normal_from);
    word.valid = vif.rx_valid === 1'b1;
    word.data = vif.rx_data;
    word.sideband = vif.rx_sideband;
    reference.update(cycle, normal, word, apb.write_done, apb.done_addr, apb.done_data);
  endfunction

  task write(bit [15:0] addr, bit [31:0] data);
    wv_bdt_dv_pkg::wv_bdt_apb_request request = apb.start(1, addr, data);
    while (!request.done) @(negedge vif.clk);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    wv_bdt_dv_pkg::wv_bdt_apb_request request = apb.start(0, addr, '0);
    while (!request.done) @(negedge vif.clk);
    data = request.result.rdata;
  endtask

  // the whole forest and its settings into staging, then a commit
  task load_forest(wv_chain_pkg::wv_forest forest);
    for (int cls = 0; cls < wv_chain_pkg::CLASSES; cls++) begin
      for (int t = 0; t < trees; t++) begin
        for (int n = 0; n < (1 << depth) - 1; n++) begin
          write(wv_chain_pkg::node_address(cls, t, n), 32'(forest.weights.node[cls][t][n]));
        end
        for (int j = 0; j < (1 << depth); j++) begin
          write(wv_chain_pkg::leaf_address(cls, t, j), forest.weights.leaf[cls][t][j] & 32'hFFF);
        end
      end
    end
    write(wv_chain_pkg::BDT_JET_BIAS, forest.weights.bias[wv_chain_pkg::CLASS_JET] & 32'hFFFF);
    write(wv_chain_pkg::BDT_EG_BIAS, forest.weights.bias[wv_chain_pkg::CLASS_EG] & 32'hFFFF);
    write(wv_chain_pkg::BDT_JET_PASS_THR, forest.pass_thr[wv_chain_pkg::CLASS_JET] & 32'h3_FFFF);
    write(wv_chain_pkg::BDT_EG_PASS_THR, forest.pass_thr[wv_chain_pkg::CLASS_EG] & 32'h3_FFFF);
    write(wv_chain_pkg::BDT_JET_SHIFT, forest.shift[wv_chain_pkg::CLASS_JET]);
    write(wv_chain_pkg::BDT_EG_SHIFT, forest.shift[wv_chain_pkg::CLASS_EG]);
    write(wv_chain_pkg::BDT_CTRL, wv_bdt_dv_pkg::CTRL_COMMIT);
  endtask

  function bit busy(longint cycle);
    return reference.busy(cycle) || !apb.idle();
  endfunction

  function int unchecked();
    return reference.expected.size();
  endfunction
endclass
