module wv_sorter
  import wv_pkg::*;
#(
    parameter int unsigned LIST_LENGTH = LIST_LEN,
    parameter int unsigned NUM_INPUTS  = NUM_PAIRS,
    parameter int unsigned KEY_W       = J_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    cand_sorter_valid,
    input  logic                    cand_sorter_first,
    input  logic                    cand_sorter_last,
    input  cand_t [ NUM_INPUTS-1:0] cand_sorter_slots,
    output cand_t [LIST_LENGTH-1:0] sorter_framer_list,
    output logic                    sorter_framer_done
);

  localparam int unsigned NUM_ENTRIES = LIST_LENGTH + NUM_INPUTS;
  localparam int unsigned RANK_W = $clog2(NUM_ENTRIES);

  cand_t [LIST_LENGTH-1:0]                 old_s1;
  cand_t [ NUM_INPUTS-1:0]                 new_s1;
  logic  [LIST_LENGTH-1:0][NUM_INPUTS-1:0] old_wins_s1;
  logic  [ NUM_INPUTS-1:0][NUM_INPUTS-1:0] new_wins_s1;
  logic  [LIST_LENGTH-1:0][    RANK_W-1:0] old_rank_s1;
  logic  [ NUM_INPUTS-1:0][    RANK_W-1:0] new_rank_s1;
  cand_t [LIST_LENGTH-1:0]                 merged_s1;

  logic  [LIST_LENGTH-1:0]                 list_valid_s2;
  cand_t [LIST_LENGTH-1:0]                 list_s2;
  logic                                    done_s2;

  // the list is dropped at the first core row, and empty slots carry zeros
  always_comb begin
    for (int i = 0; i < LIST_LENGTH; i++) begin
      old_s1[i] = cand_sorter_first ? '0 : list_s2[i];
      old_s1[i].valid = !cand_sorter_first && list_valid_s2[i];
    end
    for (int j = 0; j < NUM_INPUTS; j++) begin
      new_s1[j] = cand_sorter_slots[j].valid ? cand_sorter_slots[j] : '0;
    end
  end

  // old entries win ties against new ones, lower slots against higher ones
  always_comb begin
    for (int i = 0; i < LIST_LENGTH; i++) begin
      for (int j = 0; j < NUM_INPUTS; j++) begin
        old_wins_s1[i][j] = old_s1[i].valid && (!new_s1[j].valid ||
            (old_s1[i].value[KEY_W-1:0] >= new_s1[j].value[KEY_W-1:0]));
      end
    end
    new_wins_s1 = '0;
    for (int a = 0; a < NUM_INPUTS; a++) begin
      for (int b = a + 1; b < NUM_INPUTS; b++) begin
        new_wins_s1[a][b] = new_s1[a].valid && (!new_s1[b].valid ||
            (new_s1[a].value[KEY_W-1:0] >= new_s1[b].value[KEY_W-1:0]));
      end
    end
  end

  // rank of every entry, counted from the compares it loses
  always_comb begin
    for (int i = 0; i < LIST_LENGTH; i++) begin
      old_rank_s1[i] = RANK_W'(unsigned'(i));
      for (int j = 0; j < NUM_INPUTS; j++) begin
        old_rank_s1[i] = old_rank_s1[i] + RANK_W'(!old_wins_s1[i][j]);
      end
    end
    for (int j = 0; j < NUM_INPUTS; j++) begin
      new_rank_s1[j] = '0;
      for (int i = 0; i < LIST_LENGTH; i++) begin
        new_rank_s1[j] = new_rank_s1[j] + RANK_W'(old_wins_s1[i][j]);
      end
      for (int a = 0; a < j; a++) begin
        new_rank_s1[j] = new_rank_s1[j] + RANK_W'(new_wins_s1[a][j]);
      end
      for (int b = j + 1; b < NUM_INPUTS; b++) begin
        new_rank_s1[j] = new_rank_s1[j] + RANK_W'(!new_wins_s1[j][b]);
      end
    end
  end

  // place k takes the entry of rank k, an old entry i can only move down by up to NUM_INPUTS
  always_comb begin
    for (int k = 0; k < LIST_LENGTH; k++) begin
      merged_s1[k] = '0;
      for (int i = 0; i <= k; i++) begin
        if ((k - i <= int'(NUM_INPUTS)) && (old_rank_s1[i] == RANK_W'(k))) begin
          merged_s1[k] = merged_s1[k] | old_s1[i];
        end
      end
      for (int j = 0; j < NUM_INPUTS; j++) begin
        if (new_rank_s1[j] == RANK_W'(k)) begin
          merged_s1[k] = merged_s1[k] | new_s1[j];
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
