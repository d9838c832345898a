class wv_pf_apb_request;
  bit write;
  bit [15:0] addr;
  bit [31:0] data;
  bit done;
  wv_pf_apb_result_t result;
endclass

// APB requester; drives a cycle's inputs at the falling edge and checks the outputs late in
// the cycle, so a combinational pready is seen after penable has settled
class wv_pf_apb_host;
  virtual wv_pf_dv_if vif;
  wv_pf_model model;
  wv_pf_random noise;
  wv_pf_apb_request queue[$];
  wv_pf_apb_request current;
  longint setup;
  bit [31:0] expected_rdata;
  bit reported;
  int transfers;
  int waited;

  // the write that completes in this cycle, for the model
  bit write_done;
  bit [15:0] done_addr;
  bit [31:0] done_data;

  function new(virtual wv_pf_dv_if vif, wv_pf_model model, wv_pf_random noise);
    this.vif = vif;
    this.model = model;
    this.noise = noise;
    transfers = 0;
    waited = 0;
  endfunction

  function wv_pf_apb_request start(bit write, bit [15:0] addr, bit [31:0] data);
    wv_pf_apb_request request = new();
    request.write = write;
    request.addr  = addr;
    request.data  = data;
    request.done  = 0;
    queue.push_back(request);
    return request;
  endfunction

  function bit idle();
    return current == null && queue.size() == 0;
  endfunction

  function string describe(wv_pf_apb_request request);
    if (request.write) return $sformatf("APB write of %04h", request.addr);
    return $sformatf("APB read of %04h", request.addr);
  endfunction

  function void drive(longint cycle, bit normal, longint normal_from);
    if (current != null) begin
      vif.penable = 1'b1;
    end else if (queue.size() > 0) begin
      current = queue.pop_front();
      setup = normal ? cycle : normal_from;
      reported = 0;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = current.write;
      vif.paddr = current.addr;
      vif.pwdata = current.write ? current.data : 32'(noise.next64());
    end else begin
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = noise.chance(50);
      vif.paddr = 16'(noise.next64());
      vif.pwdata = 32'(noise.next64());
    end
  endfunction

  function void expect_ready(longint cycle, bit expected);
    string what = describe(current);
    if (vif.pready === expected || reported) return;
    check(0, $sformatf(
          "%s: pready %b in cycle %0d, expected %0d (setup in %0d)",
          what,
          vif.pready,
          cycle,
          expected,
          setup
          ));
    reported = 1;
  endfunction

  function void complete(longint cycle);
    bit expected_error = model.address_error(current.addr);
    string what = describe(current);
    wv_pf_apb_result_t result;
    result.completed = 1;
    result.setup = setup;
    result.done = cycle;
    result.waits = int'(cycle - setup - 1);
    result.rdata = vif.prdata;
    result.slverr = vif.pslverr;
    check(vif.pslverr === expected_error, $sformatf(
          "%s in cycle %0d: pslverr %b, expected %0d", what, cycle, vif.pslverr, expected_error));
    if (current.write || expected_error) begin
      check(vif.prdata === 32'h0, $sformatf(
            "%s in cycle %0d: read data %08h, expected 0", what, cycle, vif.prdata));
    end else begin
      check(vif.prdata === expected_rdata, $sformatf(
            "%s in cycle %0d (setup in %0d): %08h, expected %08h",
            what,
            cycle,
            setup,
            vif.prdata,
            expected_rdata
            ));
    end
    if (result.waits > 0) waited++;
    if (current.write) begin
      write_done = 1;
      done_addr  = current.addr;
      done_data  = current.data;
    end
    current.result = result;
    current.done   = 1;
    transfers++;
    current = null;
  endfunction

  // call before the model steps the cycle
  function void sample (longint cycle, bit normal, longint normal_from);
    write_done = 0;
    if (current == null) return;
    if (!normal) begin
      // a transfer open across reset takes the first cycle out of reset as its setup cycle
      if (setup < normal_from) setup = normal_from;
      if (vif.penable === 1'b1) expect_ready(cycle, 1'b0);
      return;
    end
    if (cycle == setup) begin
      expected_rdata = model.read_value(current.addr);
      if (vif.penable === 1'b1) expect_ready(cycle, 1'b0);
      return;
    end
    if (cycle < setup) return;
    expect_ready(cycle, 1'b1);
    if (vif.pready === 1'b1) begin
      complete(cycle);
    end else if (cycle - setup > APB_WAIT_LIMIT) begin
      check(0, $sformatf("%s: no pready after %0d cycles", describe(current), APB_WAIT_LIMIT));
      current.done = 1;
      current = null;
    end
  endfunction
endclass
