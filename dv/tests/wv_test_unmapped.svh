class wv_test_unmapped extends wv_test;

  int errors_expected;

  function new();
    super.new("unmapped");
  endfunction

  // the register map of the specification, word addresses only
  function bit listed(int addr);
    if (addr % 4 != 0) return 0;
    case (addr)
      'h0000, 'h0004, 'h0008, 'h000C, 'h0010, 'h0020, 'h0024, 'h0028, 'h002C, 'h0030, 'h0040, 'h0044,
      'h0048:
      return 1;
      'h0050: return env.spy_enable;
      default: ;
    endcase
    if (addr >= 'h0100 && addr <= 'h017C) return 1;
    if (addr >= 'h1000 && addr <= 'h1FFC) return addr % 16 != 12;
    if (addr >= 'h2000 && addr <= 'h27FC) return env.spy_enable && addr % 16 != 12;
    return 0;
  endfunction

  task expect_error(int addr);
    wv_apb_result_t result;
    bit [31:0] value;
    env.apb.read(16'(addr), value, result);
    check(result.slverr && value == '0, $sformatf(
          "read of %04h: pslverr %0d, data %08h, expected PSLVERR and 0", addr, result.slverr, value
          ));
    env.apb.write(16'(addr), 32'(env.rng.next64()), result);
    check(result.slverr, $sformatf("write of %04h: no PSLVERR", addr));
    errors_expected++;
  endtask

  task expect_value(string name, bit [31:0] expected, int first = -1, int second = -1);
    bit [31:0] value;
    env.read_reg(name, value, first, second);
    check(value == expected, $sformatf(
          "%s(%0d, %0d) reads %08h, expected %08h", name, first, second, value, expected));
  endtask

  virtual task body();
    int singles[$] = '{
        'h0000,
        'h0004,
        'h0008,
        'h000C,
        'h0010,
        'h0020,
        'h0024,
        'h0028,
        'h002C,
        'h0030,
        'h0040,
        'h0044,
        'h0048,
        'h0050
    };
    int towers[$] = '{0, 15, 16 * 15, 255, 37, 140};
    int addresses[$];
    wv_apb_result_t result;
    bit [31:0] value;

    // staging words with known contents, so that stray writes would show
    foreach (towers[i]) begin
      int row = towers[i] / 16;
      int col = towers[i] % 16;
      env.apb.write(env.address("COEF_A", row, col), 32'h1555_2AAA, result);
      env.apb.write(env.address("COEF_B", row, col), 32'h2AAA_1555, result);
      env.apb.write(env.address("PEDESTAL", row, col), 32'h0155_02AA, result);
    end

    // every unlisted word below 0x0200, a sample up to the top of the map
    for (int addr = 0; addr < 'h0200; addr += 4) if (!listed(addr)) addresses.push_back(addr);
    for (int addr = 'h0200; addr < 'h1000; addr += 'h0124) addresses.push_back(addr);
    for (int tower = 0; tower < 256; tower += 17)
      addresses.push_back('h100C + 256 * (tower % 16) + 16 * (tower / 16));
    foreach (towers[i])
      addresses.push_back('h100C + 256 * (towers[i] % 16) + 16 * (towers[i] / 16));
    for (int e = 0; e < 128; e += 11) begin
      addresses.push_back('h2000 + 16 * e);
      addresses.push_back('h2008 + 16 * e);
      addresses.push_back('h200C + 16 * e);
    end
    addresses.push_back('h27FC);
    addresses.push_back('h2800);
    addresses.push_back('h2804);
    addresses.push_back('h3000);
    addresses.push_back('h4000);
    addresses.push_back('h8000);
    addresses.push_back('hC010);
    addresses.push_back('hFFFC);
    for (int i = 0; i < 16; i++) addresses.push_back(4 * env.rng.range('h0A00, 'h3FFF));

    // byte addresses off the word, on listed registers
    foreach (singles[i])
      for (int offset = 1; offset < 4; offset++) addresses.push_back(singles[i] + offset);
    for (int k = 0; k < 8; k += 3) addresses.push_back('h0101 + 16 * k + 4 * (k % 4));
    addresses.push_back('h1002);
    addresses.push_back('h1FF9);
    addresses.push_back('h2003);
    addresses.push_back('h27F6);

    foreach (addresses[i]) if (!listed(addresses[i])) expect_error(addresses[i]);
    check(errors_expected > 150, $sformatf("only %0d unlisted addresses tried", errors_expected));

    // writes to read-only registers are ignored without error
    foreach (singles[i]) begin
      if (singles[i] inside {'h0000, 'h0004, 'h000C, 'h0040, 'h0044, 'h0048}) begin
        env.apb.write(16'(singles[i]), 32'hFFFF_FFFF, result);
        check(!result.slverr, $sformatf(
              "write of the read-only register at %04h answered PSLVERR", singles[i]));
      end
    end
    for (int k = 0; k < 8; k++) begin
      env.apb.write(env.address("CRC_ERR", k), 32'hFFFF_FFFF, result);
      check(!result.slverr, $sformatf("write of CRC_ERR[%0d] answered PSLVERR", k));
      env.apb.write(env.address("SKEW_ERR", k), 32'h0000_0001, result);
      check(!result.slverr, $sformatf("write of SKEW_ERR[%0d] answered PSLVERR", k));
    end
    if (env.spy_enable) begin
      env.apb.write(env.address("SPY_LO", 5), 32'h1234_5678, result);
      check(!result.slverr, "write of SPY_LO[5] answered PSLVERR");
    end

    // nothing was written
    expect_value("ID", ID_VALUE);
    expect_value("BUILD", {16'h0000, 8'(LATENCY), 6'b0, env.spy_enable, env.eg_enable});
    expect_value("CTRL", 32'h0000_00FF);
    expect_value("STATUS", 32'h0);
    expect_value("TX_LANE_ID", 32'(TX_LANE_ID_RESET));
    expect_value("JET_THR", 32'(JET_THR_RESET));
    expect_value("EG_THR", 32'(EG_THR_RESET));
    expect_value("EM_CUT", 32'(EM_CUT_RESET));
    expect_value("ISO_THR", 32'(ISO_THR_RESET));
    expect_value("HT_THR", 32'(HT_THR_RESET));
    expect_value("FRAMES_SENT", 32'h0);
    expect_value("ADOPTIONS", 32'h0);
    expect_value("STRETCHES", 32'h0);
    if (env.spy_enable) expect_value("SPY_CTRL", 32'h0);
    for (int k = 0; k < 8; k++) begin
      expect_value("CRC_ERR", 32'h0, k);
      expect_value("FRAMING_ERR", 32'h0, k);
      expect_value("SLIP", 32'h0, k);
      expect_value("SKEW_ERR", 32'h0, k);
    end
    foreach (towers[i]) begin
      int row = towers[i] / 16;
      int col = towers[i] % 16;
      expect_value("COEF_A", 32'h1555_2AAA, row, col);
      expect_value("COEF_B", 32'h2AAA_1555, row, col);
      expect_value("PEDESTAL", 32'h0155_02AA, row, col);
    end
  endtask

endclass

initial begin
  static wv_test_unmapped test = new();
  tests.push_back(test);
end
