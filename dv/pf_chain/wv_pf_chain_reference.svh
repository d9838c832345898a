// the correlator bench's reference model, APB requester and tx checker, stepped with the words on
// the correlator's pins
class wv_pf_reference;
  wv_pf_dv_pkg::wv_pf_model model;
  wv_pf_dv_pkg::wv_pf_apb_host apb;
  wv_pf_dv_pkg::wv_pf_tx_checker tx_checker;
  wv_pf_dv_pkg::wv_pf_random noise;

  function new(virtual wv_pf_dv_if vif, int track_wait, bit [63:0] seed);
    model = new(track_wait);
    noise = new(seed ^ 64'h0C0A_7E1A_7E5E_ED01);
    apb = new(vif, model, noise);
    tx_checker = new(vif, model);
  endfunction

  function void drive(longint cycle, bit normal, longint normal_from);
    apb.drive(cycle, normal, normal_from);
  endfunction

  // outputs of the cycle first, then the model takes the cycle's inputs
  function void sample (longint cycle, bit normal, longint normal_from,
                        wv_pf_dv_pkg::wv_pf_word_t calo, wv_pf_dv_pkg::wv_pf_word_t track);
    tx_checker.sample(cycle, normal);
    apb.sample(cycle, normal, normal_from);
    if (normal) model.step(cycle, calo, track, apb.write_done, apb.done_addr, apb.done_data);
    else model.reset(cycle);
  endfunction

  function wv_pf_dv_pkg::wv_pf_apb_request request(bit write, bit [15:0] addr, bit [31:0] data);
    return apb.start(write, addr, data);
  endfunction

  function bit idle();
    return apb.idle();
  endfunction

  function bit busy(longint cycle);
    return model.busy(cycle);
  endfunction

  function int unchecked();
    return model.expected.size();
  endfunction

  function int frames_checked();
    return tx_checker.frames_checked;
  endfunction

  function int unsigned checks();
    return wv_pf_dv_pkg::check_count;
  endfunction

  function int unsigned errors();
    return wv_pf_dv_pkg::error_count;
  endfunction

  function string stats();
    string line = "";
    foreach (model.stats[what]) line = {line, $sformatf(" %s %0d,", what, model.stats[what])};
    return line;
  endfunction
endclass
