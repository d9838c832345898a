module wv_sorter
  import wv_pkg::*;
#(
    parameter type         slot_t      = cand_t,
    parameter int unsigned LIST_LENGTH = LIST_LEN,
    parameter int unsigned NUM_INPUTS  = NUM_PAIRS,
    parameter int unsigned KEY_W       = J_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    cand_sorter_valid,
    input  logic                    cand_sorter_first,
    input  logic                    cand_sorter_last,
    input  slot_t [ NUM_INPUTS-1:0] cand_sorter_slots,
    output slot_t [LIST_LENGTH-1:0] sorter_framer_list,
    output logic                    sorter_framer_done
);

  localparam int unsigned TREE_W = 1 << $clog2(KEY_W);

  logic  [LIST_LENGTH-1:0]                 old_valid_s1;
  logic  [ NUM_INPUTS-1:0]                 new_valid_s1;
  logic  [LIST_LENGTH-1:0][NUM_INPUTS-1:0] old_wins_s1;
  logic  [ NUM_INPUTS-1:0][NUM_INPUTS-1:0] new_wins_s1;
  logic  [LIST_LENGTH-1:0][  NUM_INPUTS:0] old_shift_s1;
  logic  [ NUM_INPUTS-1:0][ LIST_LENGTH:0] ahead_old_s1;
  logic  [ NUM_INPUTS-1:0][NUM_INPUTS-1:0] ahead_new_s1;
  logic  [LIST_LENGTH-1:0][NUM_INPUTS-1:0] new_place_s1;
  slot_t [LIST_LENGTH-1:0]                 merged_s1;

  logic  [LIST_LENGTH-1:0]                 list_valid_s2;
  slot_t [LIST_LENGTH-1:0]                 list_s2;
  logic                                    done_s2;

  // key compare as a prefix tree, because a ripple compare is too slow for the loop
  function automatic logic key_ge(input logic [KEY_W-1:0] a, input logic [KEY_W-1:0] b);
    logic [TREE_W-1:0] greater;
    logic [TREE_W-1:0] equal;
    greater = '0;
    equal   = '1;
    for (int i = 0; i < KEY_W; i++) begin
      greater[i] = a[i] & ~b[i];
      equal[i]   = ~(a[i] ^ b[i]);
    end
    for (int width = 1; width < TREE_W; width = 2 * width) begin
      for (int i = 0; i < TREE_W; i += 2 * width) begin
        greater[i] = greater[i+width] | (equal[i+width] & greater[i]);
        equal[i]   = equal[i+width] & equal[i];
      end
    end
    return greater[0] | equal[0];
  endfunction

  // the list is dropped at the first core row
  always_comb begin
    for (int i = 0; i < LIST_LENGTH; i++) begin
      old_valid_s1[i] = !cand_sorter_first && list_valid_s2[i];
    end
    for (int j = 0; j < NUM_INPUTS; j++) begin
      new_valid_s1[j] = cand_sorter_slots[j].valid;
    end
  end

  // old entries win ties against new ones, lower slots against higher ones
  always_comb begin
    for (int i = 0; i < LIST_LENGTH; i++) begin
      for (int j = 0; j < NUM_INPUTS; j++) begin
        old_wins_s1[i][j] = old_valid_s1[i] &&
            (!new_valid_s1[j] ||
             key_ge(list_s2[i].value[KEY_W-1:0], cand_sorter_slots[j].value[KEY_W-1:0]));
      end
    end
    new_wins_s1 = '0;
    for (int a = 0; a < NUM_INPUTS; a++) begin
      for (int b = a + 1; b < NUM_INPUTS; b++) begin
        new_wins_s1[a][b] = new_valid_s1[a] &&
            (!new_valid_s1[b] ||
             key_ge(cand_sorter_slots[a].value[KEY_W-1:0], cand_sorter_slots[b].value[KEY_W-1:0]));
      end
    end
  end

  // old entry shift, one-hot
  always_comb begin
    for (int i = 0; i < LIST_LENGTH; i++) begin
      old_shift_s1[i] = (NUM_INPUTS + 1)'(1);
      for (int j = 0; j < NUM_INPUTS; j++) begin
        if (!old_wins_s1[i][j]) begin
          old_shift_s1[i] = old_shift_s1[i] << 1;
        end
      end
    end
  end

  // the list is sorted with its valid entries first, so the old entries that beat a new slot
  // are a prefix of the list, and their number is where its wins end
  always_comb begin
    for (int j = 0; j < NUM_INPUTS; j++) begin
      logic [LIST_LENGTH+1:0] wins;
      wins[0] = 1'b1;
      for (int i = 0; i < LIST_LENGTH; i++) begin
        wins[i+1] = old_wins_s1[i][j];
      end
      wins[LIST_LENGTH+1] = 1'b0;
      for (int m = 0; m <= LIST_LENGTH; m++) begin
        ahead_old_s1[j][m] = wins[m] && !wins[m+1];
      end
    end
  end

  // new slots ahead, one-hot
  always_comb begin
    for (int j = 0; j < NUM_INPUTS; j++) begin
      ahead_new_s1[j] = NUM_INPUTS'(1);
      for (int a = 0; a < j; a++) begin
        if (new_wins_s1[a][j]) begin
          ahead_new_s1[j] = ahead_new_s1[j] << 1;
        end
      end
      for (int b = j + 1; b < NUM_INPUTS; b++) begin
        if (!new_wins_s1[j][b]) begin
          ahead_new_s1[j] = ahead_new_s1[j] << 1;
        end
      end
    end
  end

  // new slot places
  always_comb begin
    for (int k = 0; k < LIST_LENGTH; k++) begin
      for (int j = 0; j < NUM_INPUTS; j++) begin
        new_place_s1[k][j] = 1'b0;
        for (int m = 0; m <= k; m++) begin
          if (k - m < int'(NUM_INPUTS)) begin
            new_place_s1[k][j] |= ahead_old_s1[j][m] && ahead_new_s1[j][k-m];
          end
        end
      end
    end
  end

  // place k takes the valid entry of rank k, so empty places stay zero
  always_comb begin
    for (int k = 0; k < LIST_LENGTH; k++) begin
      merged_s1[k] = '0;
      for (int i = 0; i <= k; i++) begin
        if (k - i <= int'(NUM_INPUTS)) begin
          if (old_valid_s1[i] && old_shift_s1[i][k-i]) begin
            merged_s1[k] = merged_s1[k] | list_s2[i];
          end
        end
      end
      for (int j = 0; j < NUM_INPUTS; j++) begin
        if (new_valid_s1[j] && new_place_s1[k][j]) begin
          merged_s1[k] = merged_s1[k] | cand_sorter_slots[j];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_s2 <= '0;
      done_s2       <= 1'b0;
    end else begin
      if (cand_sorter_valid) begin
        for (int k = 0; k < LIST_LENGTH; k++) begin
          list_valid_s2[k] <= merged_s1[k].valid;
        end
      end
      done_s2 <= cand_sorter_valid && cand_sorter_last;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_sorter_valid) begin
      list_s2 <= merged_s1;
    end
  end

  always_comb begin
    for (int k = 0; k < LIST_LENGTH; k++) begin
      sorter_framer_list[k] = list_s2[k];
      sorter_framer_list[k].valid = list_valid_s2[k];
    end
  end

  assign sorter_framer_done = done_s2;

endmodule
