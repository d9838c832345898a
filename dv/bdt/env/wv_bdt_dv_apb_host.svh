class wv_bdt_apb_request;
  bit write;
  bit [15:0] addr;
  bit [31:0] data;
  bit done;
  wv_bdt_apb_result_t result;
endclass

// APB requester, stepped once a cycle and checked against the model
class wv_bdt_apb_host;
  virtual wv_bdt_dv_if vif;
  wv_bdt_model model;
  wv_bdt_random noise;
  wv_bdt_apb_request queue[$];
  wv_bdt_apb_request current;
  longint effective_setup;
  bit [31:0] snapshot;
  bit snapshot_known;
  bit reported;
  int transfers;
  int waited;
  int longest_wait;

  // the write completed in this cycle, for the model
  bit write_done;
  bit [15:0] done_addr;
  bit [31:0] done_data;

  function new(virtual wv_bdt_dv_if vif, wv_bdt_model model, wv_bdt_random noise);
    this.vif = vif;
    this.model = model;
    this.noise = noise;
    transfers = 0;
    waited = 0;
    longest_wait = 0;
  endfunction

  function wv_bdt_apb_request start(bit write, bit [15:0] addr, bit [31:0] data);
    wv_bdt_apb_request request = new();
    request.write = write;
    request.addr = addr;
    request.data = data;
    request.done = 0;
    queue.push_back(request);
    return request;
  endfunction

  function bit idle();
    return current == null && queue.size() == 0;
  endfunction

  function string describe(wv_bdt_apb_request request);
    return $sformatf("APB %s of %04h", request.write ? "write" : "read", request.addr);
  endfunction

  function void drive_idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = noise.chance(50);
    vif.paddr = 16'(noise.next64());
    vif.pwdata = 32'(noise.next64());
  endfunction

  // pready expected in an access cycle, 1, 0 or UNKNOWN
  function int expected_ready(longint cycle, bit outputs_normal);
    int held;
    if (!outputs_normal || cycle <= effective_setup) return 0;
    if (!current.write) return 1;
    held = model.held_write(current.addr, current.data);
    if (held == UNKNOWN) return model.pending_in(cycle) ? UNKNOWN : 1;
    return held == 1 && model.pending_in(cycle) ? 0 : 1;
  endfunction

  function void complete(longint cycle);
    bit expected_error = model.address_error(current.addr);
    wv_bdt_apb_result_t result;
    result.completed = 1;
    result.setup = effective_setup;
    result.done = cycle;
    result.waits = int'(cycle - effective_setup - 1);
    result.rdata = vif.prdata;
    result.slverr = vif.pslverr;
    check(result.slverr === expected_error, $sformatf(
          "%s in cycle %0d: pslverr %b, expected %0d", describe(current), cycle, vif.pslverr,
          expected_error));
    if (current.write || expected_error) begin
      check(vif.prdata === 32'h0, $sformatf(
            "%s in cycle %0d: read data %08h, expected 0", describe(current), cycle, vif.prdata));
    end else if (snapshot_known) begin
      check(vif.prdata === snapshot, $sformatf(
            "%s in cycle %0d (setup in %0d): %08h, expected %08h",
            describe(current),
            cycle,
            cycle - 1,
            vif.prdata,
            snapshot
            ));
    end
    if (result.waits > 0) waited++;
    if (result.waits > longest_wait) longest_wait = result.waits;
    if (current.write) begin
      write_done = 1;
      done_addr = current.addr;
      done_data = current.data;
    end
    current.result = result;
    current.done = 1;
    transfers++;
    current = null;
  endfunction

  // outputs of the cycle first, then the inputs
  function void step(longint cycle, bit outputs_normal, bit cycle_normal, longint normal_from);
    write_done = 0;
    if (current != null) begin
      int expected = expected_ready(cycle, outputs_normal);
      vif.penable = 1'b1;
      // a transfer open across reset takes the first cycle out of reset as its setup cycle
      if (!cycle_normal && effective_setup < normal_from) effective_setup = normal_from;
      if (expected != UNKNOWN && vif.pready !== 1'(expected) && !reported) begin
        check(0, $sformatf(
              "%s: pready %b in cycle %0d, expected %0d (setup in %0d)",
              describe(current),
              vif.pready,
              cycle,
              expected,
              effective_setup
              ));
        reported = 1;
      end
      if (vif.pready === 1'b1 && cycle_normal && cycle > effective_setup) begin
        complete(cycle);
      end else if (cycle - effective_setup > APB_WAIT_LIMIT) begin
        check(0, $sformatf("%s: no pready after %0d cycles", describe(current), APB_WAIT_LIMIT));
        current.done = 1;
        current = null;
        drive_idle();
        return;
      end
    end else if (queue.size() > 0) begin
      current = queue.pop_front();
      effective_setup = cycle_normal ? cycle : normal_from;
      reported = 0;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = current.write;
      vif.paddr = current.addr;
      vif.pwdata = current.write ? current.data : 32'(noise.next64());
    end else begin
      drive_idle();
    end
    if (current != null) snapshot_known = model.read_value(current.addr, cycle, snapshot);
  endfunction
endclass
