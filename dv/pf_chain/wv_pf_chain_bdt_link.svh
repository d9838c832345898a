// one bit error planned on the link into the classifier
class wv_pf_flip;
  wv_pf_tick record;
  int word;
  bit in_sideband;
  int position;
  longint cycle = -1;
  bit applied;

  function string describe();
    return $sformatf(
        "%s bit %0d of word %0d of %s",
        in_sideband ? "sideband" : "payload",
        position,
        word,
        record.describe()
    );
  endfunction
endclass

// the link from the trigger processor's tx lane to the classifier's rx lane, with the planned bit
// errors
class wv_pf_link_fault;
  virtual wv_dv_if source;
  virtual wv_bdt_dv_if sink;
  wv_pf_flip flips[$];
  wv_pf_flip waiting[$];
  wv_pf_flip by_cycle[longint];
  int applied;

  // word-15 cycles of the frames on the link, in order
  longint ends[$];

  function new(virtual wv_dv_if source, virtual wv_bdt_dv_if sink);
    this.source = source;
    this.sink = sink;
    applied = 0;
  endfunction

  function void flip(wv_pf_tick record, int word, bit in_sideband, int position);
    wv_pf_flip planned = new();
    planned.record = record;
    planned.word = word;
    planned.in_sideband = in_sideband;
    planned.position = position;
    flips.push_back(planned);
    waiting.push_back(planned);
  endfunction

  // a flip gets its cycle once the trigger processor's environment has planned its tick
  function void schedule(longint cycle);
    for (int i = waiting.size() - 1; i >= 0; i--) begin
      wv_pf_flip planned = waiting[i];
      if (planned.record.trigger_c < 0) continue;
      planned.cycle = planned.record.trigger_c - (WORDS - 1) + planned.word;
      check(planned.cycle > cycle && !by_cycle.exists(planned.cycle), $sformatf(
            "bench: %s planned for cycle %0d in cycle %0d", planned.describe(), planned.cycle, cycle
            ));
      by_cycle[planned.cycle] = planned;
      waiting.delete(i);
    end
  endfunction

  // the trigger processor's word of the cycle onto the classifier's pins, at the falling edge
  function void drive(longint cycle);
    logic valid = source.tx_valid;
    logic [63:0] data = source.tx_data;
    logic [3:0] sideband = source.tx_sideband;
    schedule(cycle);
    if (by_cycle.exists(cycle)) begin
      wv_pf_flip planned = by_cycle[cycle];
      by_cycle.delete(cycle);
      if (valid === 1'b1 && data[63:60] === 4'(planned.word)) begin
        if (planned.in_sideband) sideband[planned.position] = ~sideband[planned.position];
        else data[planned.position] = ~data[planned.position];
        planned.applied = 1;
        applied++;
      end else begin
        check(0, $sformatf(
              "bench: %s in cycle %0d, but the link carries valid %b, index %h",
              planned.describe(),
              cycle,
              valid,
              data[63:60]
              ));
      end
    end
    if (valid === 1'b1 && data[63:60] === 4'(WORDS - 1)) ends.push_back(cycle);
    sink.rx_valid = valid;
    sink.rx_data = data;
    sink.rx_sideband = sideband;
  endfunction

  function wv_pf_flip find(wv_pf_tick record);
    foreach (flips[i]) if (flips[i].record == record) return flips[i];
    return null;
  endfunction
endclass
