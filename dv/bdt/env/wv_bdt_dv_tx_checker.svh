// tx pins against the model in every cycle
class wv_bdt_tx_checker;
  virtual wv_bdt_dv_if vif;
  wv_bdt_model model;
  int words_checked;
  int frames_checked;
  int mismatches;

  function new(virtual wv_bdt_dv_if vif, wv_bdt_model model);
    this.vif = vif;
    this.model = model;
  endfunction

  function string difference(bit [63:0] expected, logic [63:0] actual, int w);
    logic [63:0] diff = expected ^ actual;
    string fields = "";
    if (diff[63:60] != 0) fields = {fields, " index"};
    if (w < JETS) begin
      if (diff[31:0] != 0) fields = {fields, " jet fields"};
      if (w >= 4 && diff[49:32] != 0) fields = {fields, " results"};
      if (w == 4 && diff[57:50] != 0) fields = {fields, " epoch"};
      if (w < 4 && diff[59:32] != 0) fields = {fields, " summary"};
      if (w >= 4 && (diff[59:58] != 0 || (w > 4 && diff[57:50] != 0))) fields = {fields, " zero bits"};
    end else begin
      if (diff[50:0] != 0) fields = {fields, " e/g fields"};
      if (diff[59:51] != 0) fields = {fields, " result"};
    end
    return fields;
  endfunction

  function void sample(longint cycle, bit outputs_normal);
    logic valid = vif.tx_valid;
    logic [63:0] data = vif.tx_data;
    logic [3:0] sideband = vif.tx_sideband;
    wv_bdt_tx_expect_t word;
    if (!outputs_normal || !model.expected.exists(cycle)) begin
      if (valid !== 1'b0) begin
        check(0, $sformatf("tx_valid %b in cycle %0d, no word expected%s", valid, cycle,
                           outputs_normal ? "" : " (reset)"));
      end
      return;
    end
    word = model.expected[cycle];
    model.expected.delete(cycle);
    words_checked++;
    if (valid === 1'b1 && data === word.data && sideband === word.sideband) begin
      check(1, "");
      if (word.word == WORDS - 1) frames_checked++;
      return;
    end
    mismatches++;
    if (mismatches > 40) begin
      check_count++;
      error_count++;
      return;
    end
    if (valid !== 1'b1) begin
      check(0, $sformatf("cycle %0d: tx_valid %b, expected word %0d of frame %0d", cycle, valid,
                         word.word, word.frame));
    end else begin
      check(0, $sformatf(
            "cycle %0d, word %0d of %s: tx %016h/%h, expected %016h/%h, differs in%s%s",
            cycle,
            word.word,
            model.describe_frame(word.frame),
            data,
            sideband,
            word.data,
            word.sideband,
            difference(word.data, data, word.word),
            sideband !== word.sideband ? " sideband" : ""
            ));
    end
  endfunction
endclass
