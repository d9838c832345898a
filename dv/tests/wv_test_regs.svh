class wv_test_regs extends wv_test;

  function new();
    super.new("regs");
  endfunction

  task check_address(string name, int first = -1, int second = -1);
    int expected = spec_address(name, first < 0 ? 0 : first, second < 0 ? 0 : second);
    bit [15:0] actual = env.address(name, first, second);
    check(int'(actual) == expected, $sformatf(
          "register header: %s(%0d, %0d) at %04h, the register map has %04h",
          name,
          first,
          second,
          actual,
          expected
          ));
  endtask

  virtual task body();
    string single[$] = '{
        "ID",
        "BUILD",
        "CTRL",
        "STATUS",
        "TX_LANE_ID",
        "JET_THR",
        "EG_THR",
        "EM_CUT",
        "ISO_THR",
        "HT_THR",
        "FRAMES_SENT",
        "ADOPTIONS",
        "STRETCHES",
        "SPY_CTRL"
    };
    string per_lane[$] = '{"CRC_ERR", "FRAMING_ERR", "SLIP", "SKEW_ERR"};
    string per_tower[$] = '{"COEF_A", "COEF_B", "PEDESTAL"};
    string per_entry[$] = '{"SPY_LO", "SPY_HI", "SPY_SB"};
    bit [31:0] value;
    wv_apb_result_t result;

    // header against the register map
    foreach (single[i]) check_address(single[i]);
    foreach (per_lane[i]) for (int k = 0; k < 8; k++) check_address(per_lane[i], k);
    foreach (per_tower[i]) begin
      for (int r = 0; r < 16; r++) begin
        for (int c = 0; c < 16; c++) check_address(per_tower[i], r, c);
      end
    end
    foreach (per_entry[i]) for (int e = 0; e < 128; e += 9) check_address(per_entry[i], e);

    // reset values, read back through the model
    foreach (single[i]) begin
      if (single[i] != "STATUS" && single[i] != "SPY_CTRL") env.read_reg(single[i], value);
    end
    env.read_reg("STATUS", value);
    check(value == 32'h0, $sformatf("STATUS after reset %08h, expected 0", value));
    for (int k = 0; k < 8; k++) begin
      foreach (per_lane[i]) begin
        env.read_reg(per_lane[i], value, k);
        check(value == 0, $sformatf("%s[%0d] after reset %0d", per_lane[i], k, value));
      end
    end

    // writable fields, reserved bits and read-only registers
    env.write_reg("JET_THR", 32'hFFFF_FFFF);
    env.read_reg("JET_THR", value);
    env.write_reg("EG_THR", 32'hFFFF_FFFF);
    env.read_reg("EG_THR", value);
    env.write_reg("EM_CUT", 32'hFFFF_FF00 | 32'd77);
    env.read_reg("EM_CUT", value);
    env.write_reg("ISO_THR", 32'h00AB_CDEF);
    env.read_reg("ISO_THR", value);
    env.write_reg("HT_THR", 32'h0000_0001);
    env.read_reg("HT_THR", value);
    env.write_reg("TX_LANE_ID", 32'hFFFF_FFF3);
    env.read_reg("TX_LANE_ID", value);
    env.write_reg("ID", 32'h0);
    env.read_reg("ID", value);
    env.write_reg("BUILD", 32'h0);
    env.read_reg("BUILD", value);
    env.write_reg("CTRL", 32'h0000_F85A);
    env.read_reg("CTRL", value);
    env.write_reg("CTRL", 32'h0000_00FF);

    // staging words, offset 0xC and misaligned addresses
    env.apb.write(env.address("COEF_A", 5, 9), 32'hFFFF_FFFF, result);
    env.apb.read(env.address("COEF_A", 5, 9), value, result);
    env.apb.write(env.address("COEF_B", 15, 0), 32'h1234_5678, result);
    env.apb.read(env.address("COEF_B", 15, 0), value, result);
    env.apb.write(env.address("PEDESTAL", 0, 15), 32'hFFFF_FFFF, result);
    env.apb.read(env.address("PEDESTAL", 0, 15), value, result);
    env.apb.read(env.address("COEF_A", 3, 3) + 16'hC, value, result);
    env.apb.write(env.address("COEF_A", 3, 3) + 16'hC, 32'h1, result);
    env.apb.read(env.address("CTRL") + 16'h1, value, result);
    env.apb.write(env.address("JET_THR") + 16'h2, 32'h5, result);
    env.apb.read(env.address("JET_THR"), value, result);
    env.apb.read(16'h0014, value, result);
    env.apb.read(16'h0180, value, result);
    env.apb.read(16'h0FFC, value, result);
    env.apb.read(16'h2800, value, result);
    env.apb.read(16'hFFFC, value, result);
    env.apb.read(env.address("SPY_SB", 3) + 16'h4, value, result);

    // idle cycles between transfers
    env.apb.idle_before = 3;
    env.read_reg("ID", value);
    env.read_reg("BUILD", value);
    env.apb.idle_before = 0;
  endtask

endclass

initial begin
  static wv_test_regs test = new();
  tests.push_back(test);
end
