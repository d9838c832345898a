module wv_cand_builder
  import wv_pkg::*;
#(
    parameter bit EG_EN = 1'b1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  window_row_t                 engine_cand_windows,
    // the e/gamma thresholds are left unused when EG_EN is 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  thresholds_t                 ctrl_cand_thresholds,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        cand_sorter_valid,
    output logic                        cand_sorter_first,
    output logic                        cand_sorter_last,
    output jet_cand_t   [NUM_PAIRS-1:0] cand_jet_slots,
    output cand_t       [NUM_PAIRS-1:0] cand_eg_slots,
    output logic        [     HT_W-1:0] cand_framer_ht
);

  localparam int unsigned NUM_CORE = CORE_LAST - CORE_FIRST + 1;
  localparam int unsigned PRODUCT_W = G_W + EM_T_W;
  localparam int unsigned HT_LOW_W = HT_W / 2;

  window_row_t                            windows_s1;
  logic                                   sample_s1;
  logic        [        J_W-1:0]          jet_thr_tick;
  logic        [        J_W-1:0]          ht_thr_tick;

  logic                                   row_valid_s2;
  logic        [      ROW_W-1:0]          row_s2;
  logic        [NUM_CENTRES-1:0][J_W-1:0] jet_values_s1;
  logic        [NUM_CENTRES-1:0][J_W-1:0] jet_values_s2;
  logic        [   NUM_CORE-1:0]          jet_sat_s1;
  logic        [   NUM_CORE-1:0]          jet_sat_s2;
  logic        [   NUM_CORE-1:0]          jet_pass_s1;
  logic        [   NUM_CORE-1:0]          ht_pass_s1;
  logic        [   NUM_CORE-1:0]          jet_pass_s2;
  logic        [   NUM_CORE-1:0]          ht_pass_s2;
  logic        [   NUM_CORE-1:0]          jet_peak_s2;
  logic        [   NUM_CORE-1:0]          jet_found_s2;
  logic        [   NUM_CORE-1:0]          ht_found_s2;
  logic                                   core_row_s2;

  jet_cand_t   [  NUM_PAIRS-1:0]          jet_slots_s2;
  logic        [  NUM_PAIRS-1:0]          ht_slots_s2;
  jet_cand_t   [  NUM_PAIRS-1:0]          jet_slots_s3;
  logic        [  NUM_PAIRS-1:0]          ht_slots_s3;
  logic                                   slots_valid_s3;
  logic                                   slots_first_s3;
  logic                                   slots_last_s3;

  logic        [       HT_W-1:0]          ht_total_s3;
  logic        [       HT_W-1:0]          ht_total_s4;

  assign windows_s1 = engine_cand_windows;

  // thresholds switch with centre row 2, when no row of the previous tick is left here
  assign sample_s1  = windows_s1.valid && (windows_s1.row == ROW_W'(CENTRE_FIRST));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jet_thr_tick <= JET_THR_RESET;
      ht_thr_tick  <= HT_THR_RESET;
    end else if (sample_s1) begin
      jet_thr_tick <= ctrl_cand_thresholds.jet;
      ht_thr_tick  <= ctrl_cand_thresholds.ht;
    end
  end

  // stage A: threshold compares
  always_comb begin
    for (int i = 0; i < NUM_CENTRES; i++) begin
      jet_values_s1[i] = windows_s1.windows[i].j;
    end
    for (int q = 0; q < NUM_CORE; q++) begin
      jet_sat_s1[q]  = windows_s1.windows[q+1].j_sat;
      jet_pass_s1[q] = windows_s1.windows[q+1].j >= jet_thr_tick;
      ht_pass_s1[q]  = windows_s1.windows[q+1].j >= ht_thr_tick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_s2 <= 1'b0;
    end else begin
      row_valid_s2 <= windows_s1.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (windows_s1.valid) begin
      row_s2        <= windows_s1.row;
      jet_values_s2 <= jet_values_s1;
      jet_sat_s2    <= jet_sat_s1;
      jet_pass_s2   <= jet_pass_s1;
      ht_pass_s2    <= ht_pass_s1;
    end
  end

  // stage B: local maxima against the next row, pair compaction
  assign core_row_s2 = row_valid_s2 && (row_s2 >= ROW_W'(CORE_FIRST)) &&
      (row_s2 <= ROW_W'(CORE_LAST));

  wv_local_max #(
      .WIDTH(J_W)
  ) u_jet_max (
      .clk                   (clk),
      .cand_max_next_valid_s1(windows_s1.valid),
      .cand_max_next_s1      (jet_values_s1),
      .cand_max_this_s2      (jet_values_s2),
      .cand_max_peak_s2      (jet_peak_s2)
  );

  assign jet_found_s2 = jet_peak_s2 & jet_pass_s2;
  assign ht_found_s2  = jet_found_s2 & ht_pass_s2;

  // two neighbours are never both maxima, so each column pair holds at most one
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      logic right;
      right = jet_found_s2[2*p+1];
      jet_slots_s2[p] = '{
          valid: jet_found_s2[2*p] | jet_found_s2[2*p+1],
          value: jet_values_s2[2*p+1+int'(right)],
          row: row_s2,
          col: COL_W'(unsigned'(int'(CORE_FIRST) + 2 * p + int'(right))),
          sat: jet_sat_s2[2*p+int'(right)]
      };
      ht_slots_s2[p] = ht_found_s2[2*p] | ht_found_s2[2*p+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_valid_s3 <= 1'b0;
      slots_first_s3 <= 1'b0;
      slots_last_s3  <= 1'b0;
    end else begin
      slots_valid_s3 <= core_row_s2;
      slots_first_s3 <= core_row_s2 && (row_s2 == ROW_W'(CORE_FIRST));
      slots_last_s3  <= core_row_s2 && (row_s2 == ROW_W'(CORE_LAST));
    end
  end

  always_ff @(posedge clk) begin
    if (core_row_s2) begin
      jet_slots_s3 <= jet_slots_s2;
      ht_slots_s3  <= ht_slots_s2;
    end
  end

  assign cand_sorter_valid = slots_valid_s3;
  assign cand_sorter_first = slots_first_s3;
  assign cand_sorter_last  = slots_last_s3;
  assign cand_jet_slots    = jet_slots_s3;

  // H_T over every jet above its threshold, sent or not. The row and the running total are
  // reduced in carry-save form and resolved by a carry-select add, to keep the carry chain short.
  always_comb begin
    logic [NUM_PAIRS:0][HT_W-1:0] terms;
    logic [HT_W-1:0] sum;
    logic [HT_W-1:0] carry;
    logic [HT_LOW_W:0] low;
    logic [HT_W-HT_LOW_W-1:0] high_without_carry;
    logic [HT_W-HT_LOW_W-1:0] high_with_carry;
    int count;

    for (int p = 0; p < NUM_PAIRS; p++) begin
      terms[p] = ht_slots_s3[p] ? HT_W'(jet_slots_s3[p].value) : '0;
    end
    terms[NUM_PAIRS] = slots_first_s3 ? '0 : ht_total_s4;

    // carry-save reduction
    count = NUM_PAIRS + 1;
    while (count > 2) begin
      int kept;
      kept = 0;
      for (int t = 0; t + 2 < count; t += 3) begin
        logic [HT_W-1:0] a;
        logic [HT_W-1:0] b;
        logic [HT_W-1:0] c;
        a = terms[t];
        b = terms[t+1];
        c = terms[t+2];
        terms[kept] = a ^ b ^ c;
        terms[kept+1] = ((a & b) | (a & c) | (b & c)) << 1;
        kept += 2;
      end
      for (int t = count - count % 3; t < count; t++) begin
        terms[kept] = terms[t];
        kept++;
      end
      count = kept;
    end

    // carry-select add
    sum = terms[0];
    carry = terms[1];
    low = {1'b0, sum[HT_LOW_W-1:0]} + {1'b0, carry[HT_LOW_W-1:0]};
    high_without_carry = sum[HT_W-1:HT_LOW_W] + carry[HT_W-1:HT_LOW_W];
    high_with_carry = sum[HT_W-1:HT_LOW_W] + carry[HT_W-1:HT_LOW_W] + 1'b1;
    ht_total_s3 = {low[HT_LOW_W] ? high_with_carry : high_without_carry, low[HT_LOW_W-1:0]};
  end

  always_ff @(posedge clk) begin
    if (slots_valid_s3) begin
      ht_total_s4 <= ht_total_s3;
    end
  end

  assign cand_framer_ht = ht_total_s4;

  // e/gamma clusters
  if (EG_EN) begin : g_eg
    localparam int unsigned ISO_W = J_W + 1;
    localparam int unsigned SIGN_TREE_W = 1 << $clog2(PRODUCT_W);

    logic  [        G_W-1:0]          eg_thr_tick;
    logic  [     EM_T_W-1:0]          em_cut_tick;
    logic  [        J_W-1:0]          iso_thr_tick;

    logic  [NUM_CENTRES-1:0][G_W-1:0] eg_values_s1;
    logic  [NUM_CENTRES-1:0][G_W-1:0] eg_values_s2;
    logic  [   NUM_CORE-1:0]          eg_sat_s1;
    logic  [   NUM_CORE-1:0]          eg_sat_s2;
    logic  [   NUM_CORE-1:0][G_W-1:0] f3_s1;
    logic  [   NUM_CORE-1:0][G_W-1:0] f3_s2;
    logic  [   NUM_CORE-1:0]          eg_pass_s1;
    logic  [   NUM_CORE-1:0]          iso_s1;
    logic  [   NUM_CORE-1:0]          eg_pass_s2;
    logic  [   NUM_CORE-1:0]          iso_s2;
    logic  [   NUM_CORE-1:0]          eg_peak_s2;
    logic  [   NUM_CORE-1:0]          eg_found_s2;
    cand_t [  NUM_PAIRS-1:0]          eg_slots_s2;
    cand_t [  NUM_PAIRS-1:0]          eg_slots_s3;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eg_thr_tick  <= EG_THR_RESET;
        em_cut_tick  <= EM_CUT_RESET;
        iso_thr_tick <= ISO_THR_RESET;
      end else if (sample_s1) begin
        eg_thr_tick  <= ctrl_cand_thresholds.eg;
        em_cut_tick  <= ctrl_cand_thresholds.em_t;
        iso_thr_tick <= ctrl_cand_thresholds.iso;
      end
    end

    // 256 F3 >= t G, with the product kept in carry-save form and only the sign of the
    // difference resolved by a prefix tree, because the multiply and compare in series are too slow
    function automatic logic em_cut_passes(input logic [G_W-1:0] f3, input logic [G_W-1:0] g,
                                           input logic [EM_T_W-1:0] cut);
      logic [EM_T_W-1:0][PRODUCT_W-1:0] rows;
      logic [PRODUCT_W:0] cut_f3;
      logic [PRODUCT_W:0] minus_sum;
      logic [PRODUCT_W:0] minus_carry;
      logic [PRODUCT_W:0] sum;
      logic [PRODUCT_W:0] carry;
      logic [PRODUCT_W:0] majority;
      logic [SIGN_TREE_W-1:0] generate_bits;
      logic [SIGN_TREE_W-1:0] propagate_bits;
      int count;

      // product rows reduced to two
      for (int i = 0; i < EM_T_W; i++) begin
        rows[i] = cut[i] ? PRODUCT_W'(g) << i : '0;
      end
      count = EM_T_W;
      while (count > 2) begin
        int kept;
        kept = 0;
        for (int r = 0; r + 2 < count; r += 3) begin
          logic [PRODUCT_W-1:0] a;
          logic [PRODUCT_W-1:0] b;
          logic [PRODUCT_W-1:0] c;
          a = rows[r];
          b = rows[r+1];
          c = rows[r+2];
          rows[kept] = a ^ b ^ c;
          rows[kept+1] = ((a & b) | (a & c) | (b & c)) << 1;
          kept += 2;
        end
        for (int r = count - count % 3; r < count; r++) begin
          rows[kept] = rows[r];
          kept++;
        end
        count = kept;
      end

      // 256 F3 minus both rows, the two's complement ones added as the carry-in and bit 0
      cut_f3 = (PRODUCT_W + 1)'({f3, 8'd0});
      minus_sum = ~(PRODUCT_W + 1)'(rows[0]);
      minus_carry = ~(PRODUCT_W + 1)'(rows[1]);
      sum = cut_f3 ^ minus_sum ^ minus_carry;
      majority = (cut_f3 & minus_sum) | (cut_f3 & minus_carry) | (minus_sum & minus_carry);
      carry = (majority << 1) | (PRODUCT_W + 1)'(1);

      // carry into the sign bit
      generate_bits = '0;
      propagate_bits = '1;
      for (int i = 0; i < PRODUCT_W; i++) begin
        generate_bits[i]  = sum[i] & carry[i];
        propagate_bits[i] = sum[i] | carry[i];
      end
      generate_bits[0] = generate_bits[0] | propagate_bits[0];
      for (int width = 1; width < SIGN_TREE_W; width = 2 * width) begin
        for (int i = 0; i < SIGN_TREE_W; i += 2 * width) begin
          generate_bits[i]  = generate_bits[i+width] | (propagate_bits[i+width] & generate_bits[i]);
          propagate_bits[i] = propagate_bits[i+width] & propagate_bits[i];
        end
      end
      return !(sum[PRODUCT_W] ^ carry[PRODUCT_W] ^ generate_bits[0]);
    endfunction

    // EM cut and isolation
    always_comb begin
      for (int i = 0; i < NUM_CENTRES; i++) begin
        eg_values_s1[i] = windows_s1.windows[i].g;
      end
      for (int q = 0; q < NUM_CORE; q++) begin
        eg_sat_s1[q] = windows_s1.windows[q+1].g_sat;
        f3_s1[q] = windows_s1.windows[q+1].f3;
        eg_pass_s1[q] = (windows_s1.windows[q+1].g >= eg_thr_tick) &&
            em_cut_passes(windows_s1.windows[q+1].f3, windows_s1.windows[q+1].g, em_cut_tick);
        iso_s1[q] = ISO_W'(windows_s1.windows[q+1].j) <=
            ISO_W'(windows_s1.windows[q+1].g) + ISO_W'(iso_thr_tick);
      end
    end

    always_ff @(posedge clk) begin
      if (windows_s1.valid) begin
        eg_values_s2 <= eg_values_s1;
        eg_sat_s2    <= eg_sat_s1;
        f3_s2        <= f3_s1;
        eg_pass_s2   <= eg_pass_s1;
        iso_s2       <= iso_s1;
      end
    end

    wv_local_max #(
        .WIDTH(G_W)
    ) u_eg_max (
        .clk                   (clk),
        .cand_max_next_valid_s1(windows_s1.valid),
        .cand_max_next_s1      (eg_values_s1),
        .cand_max_this_s2      (eg_values_s2),
        .cand_max_peak_s2      (eg_peak_s2)
    );

    assign eg_found_s2 = eg_peak_s2 & eg_pass_s2;

    always_comb begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        logic right;
        right = eg_found_s2[2*p+1];
        eg_slots_s2[p] = '{
            valid: eg_found_s2[2*p] | eg_found_s2[2*p+1],
            value: J_W'(eg_values_s2[2*p+1+int'(right)]),
            row: row_s2,
            col: COL_W'(unsigned'(int'(CORE_FIRST) + 2 * p + int'(right))),
            sat: eg_sat_s2[2*p+int'(right)],
            iso: iso_s2[2*p+int'(right)],
            f3: f3_s2[2*p+int'(right)]
        };
      end
    end

    always_ff @(posedge clk) begin
      if (core_row_s2) begin
        eg_slots_s3 <= eg_slots_s2;
      end
    end

    assign cand_eg_slots = eg_slots_s3;
  end else begin : g_no_eg
    assign cand_eg_slots = '0;
  end

endmodule
