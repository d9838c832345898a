function automatic string transfer_kind(bit write);
  if (write) return "write";
  return "read";
endfunction

// APB requester; every task starts and ends at a falling clock edge
class wv_apb_host;
  virtual wv_dv_if vif;
  wv_model model;
  wv_random noise;
  int idle_before;
  bit check_responses;
  bit in_reset_window;

  function new(virtual wv_dv_if vif, wv_model model);
    this.vif = vif;
    this.model = model;
    noise = new(64'h5EED_AB1E);
    idle_before = 0;
    check_responses = 1;
  endfunction

  function void park();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = '0;
    vif.pwdata = '0;
  endfunction

  task transfer(bit write, bit [15:0] addr, bit [31:0] wdata, output wv_apb_result_t result);
    longint access;
    int expected_slverr;
    longint release_at;
    bit [31:0] expected_data;
    repeat (idle_before) begin
      vif.psel = 0;
      vif.penable = 0;
      @(negedge vif.clk);
    end
    vif.psel = 1;
    vif.penable = 0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'(noise.next64());
    result.setup = vif.cycle;
    @(negedge vif.clk);
    vif.penable = 1;
    access = vif.cycle;
    result.waits = 0;
    while (vif.pready !== 1'b1) begin
      result.waits++;
      if (result.waits > APB_WAIT_LIMIT) begin
        check(0, $sformatf(
              "APB %s of %04h: no pready after %0d cycles", transfer_kind(write), addr, result.waits
              ));
        break;
      end
      @(negedge vif.clk);
    end
    result.done   = vif.cycle;
    result.rdata  = vif.prdata;
    result.slverr = vif.pslverr;
    if (check_responses && !in_reset_window) begin
      expected_slverr = model.expected_slverr(addr, write, result.setup);
      if (expected_slverr != UNKNOWN) begin
        check(result.slverr == expected_slverr[0], $sformatf(
              "APB %s of %04h: pslverr %0d, expected %0d",
              transfer_kind(
                  write
              ),
              addr,
              result.slverr,
              expected_slverr
              ));
      end
      // only a write to a staging register or a commit waits for a pending commit
      if (write && expected_slverr == 0 &&
          (addr >= 'h1000 && addr < 'h2000 || addr == 'h0008 && wdata[9])) begin
        release_at = model.release_cycle(access);
        if (release_at != UNKNOWN) begin
          check(result.done == release_at, $sformatf(
                "APB write of %04h in cycle %0d: completed in cycle %0d, expected %0d",
                addr,
                access,
                result.done,
                release_at
                ));
        end
      end else begin
        check(result.waits == 0, $sformatf(
              "APB %s of %04h: %0d wait cycles, expected none",
              transfer_kind(
                  write
              ),
              addr,
              result.waits
              ));
      end
      if (write) begin
        check(result.rdata == '0, $sformatf(
              "APB write of %04h: read data %08h, expected 0", addr, result.rdata));
      end
      if (!write && model.expected_read(addr, expected_data, result.setup)) begin
        check(result.rdata == expected_data, $sformatf(
              "APB read of %04h: %08h, expected %08h", addr, result.rdata, expected_data));
      end
    end
    if (write && !result.slverr) model.write_effect(addr, wdata, result.done);
    @(negedge vif.clk);
    park();
  endtask

  task write(bit [15:0] addr, bit [31:0] data, output wv_apb_result_t result);
    transfer(1, addr, data, result);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output wv_apb_result_t result);
    transfer(0, addr, '0, result);
    data = result.rdata;
  endtask
endclass
