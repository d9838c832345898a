// output pins against the model in every cycle
class wv_pf_tx_checker;
  virtual wv_pf_dv_if vif;
  wv_pf_model model;
  int words_checked;
  int frames_checked;
  int mismatches;

  function new(virtual wv_pf_dv_if vif, wv_pf_model model);
    this.vif = vif;
    this.model = model;
    words_checked = 0;
    frames_checked = 0;
    mismatches = 0;
  endfunction

  function string difference(bit [63:0] expected, logic [63:0] actual, int w);
    logic [63:0] diff = expected ^ actual;
    string fields = "";
    if (diff[63:60] != 0) fields = {fields, " index"};
    for (int half = 0; half < 2; half++) begin
      logic [29:0] part = diff[30*half+:30];
      string name = w < 8 ? $sformatf(
          "track %0d", 2 * w + half
      ) : w < 12 ? $sformatf(
          "jet %0d", 2 * (w - 8) + half
      ) : $sformatf(
          "cluster %0d", 2 * (w - 12) + half
      );
      if (part[13:0] != 0) fields = {fields, " ", name, " pT"};
      if (part[25:14] != 0) fields = {fields, " ", name, " position"};
      if (part[29:26] != 0) fields = {fields, " ", name, " type or charge"};
    end
    return fields;
  endfunction

  function void sample (longint cycle, bit normal);
    logic valid = vif.tx_valid;
    logic [63:0] data = vif.tx_data;
    logic [3:0] sideband = vif.tx_sideband;
    wv_pf_tx_expect_t word;
    if (!normal || !model.tx_word(cycle, word)) begin
      if (valid !== 1'b0) begin
        mismatches++;
        if (mismatches <= 40) begin
          check(0, $sformatf(
                "tx_valid %b in cycle %0d, no word expected%s",
                valid,
                cycle,
                pick(
                    normal, "", " (reset)"
                )
                ));
        end else begin
          check_count++;
          error_count++;
        end
      end
      return;
    end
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
      check(0, $sformatf(
            "cycle %0d: tx_valid %b, expected word %0d of %s",
            cycle,
            valid,
            word.word,
            model.describe_pass(
                word.pass
            )
            ));
    end else begin
      check(0, $sformatf(
            "cycle %0d, word %0d of %s: tx %016h/%h, expected %016h/%h, differs in%s%s",
            cycle,
            word.word,
            model.describe_pass(
                word.pass
            ),
            data,
            sideband,
            word.data,
            word.sideband,
            difference(
                word.data, data, word.word
            ),
            pick(
                sideband !== word.sideband, " sideband", ""
            )
            ));
    end
  endfunction
endclass
