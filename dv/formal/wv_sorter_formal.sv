module wv_sorter_formal
  import wv_pkg::*;
#(
    parameter int unsigned LIST_LENGTH = 3,
    parameter int unsigned NUM_INPUTS  = 2,
    parameter int unsigned KEY_W       = 3
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic first,
    input logic last,
    input logic [NUM_INPUTS-1:0] slot_valid,
    input logic [NUM_INPUTS-1:0][KEY_W-1:0] slot_value,
    input logic [ROW_W-1:0] row,
    input logic [NUM_INPUTS-1:0][COL_W-1:0] slot_col,
    input logic [NUM_INPUTS-1:0] slot_sat
);

  typedef struct packed {
    logic valid;
    logic [KEY_W-1:0] value;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic sat;
  } slot_t;

  typedef slot_t [LIST_LENGTH-1:0] list_t;

  logic                   started = 1'b0;

  slot_t [NUM_INPUTS-1:0] slots;
  list_t                  list;
  logic                   done;

  list_t                  expected;
  list_t                  expected_next;
  logic                   merged;
  logic                   listed_row_valid;
  logic  [     ROW_W-1:0] listed_row;
  logic                   done_expected;

  // specified order: value descending, then lower row, then lower column
  function automatic logic ahead(input slot_t a, input slot_t b);
    if (a.value != b.value) begin
      return a.value > b.value;
    end
    if (a.row != b.row) begin
      return a.row < b.row;
    end
    return a.col < b.col;
  endfunction

  // insertion into a list kept in that order, the last place falling off
  function automatic list_t insert(input list_t old_list, input slot_t x);
    list_t new_list;
    logic  placed;
    placed   = 1'b0;
    new_list = old_list;
    if (x.valid) begin
      for (int k = 0; k < LIST_LENGTH; k++) begin
        if (!placed && (!old_list[k].valid || ahead(x, old_list[k]))) begin
          placed = 1'b1;
          new_list[k] = x;
          for (int m = k + 1; m < LIST_LENGTH; m++) begin
            new_list[m] = old_list[m-1];
          end
        end
      end
    end
    return new_list;
  endfunction

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    for (int j = 0; j < NUM_INPUTS; j++) begin
      slots[j] = '{
          valid: slot_valid[j],
          value: slot_value[j],
          row: row,
          col: slot_col[j],
          sat: slot_sat[j]
      };
    end
  end

  wv_sorter #(
      .slot_t     (slot_t),
      .LIST_LENGTH(LIST_LENGTH),
      .NUM_INPUTS (NUM_INPUTS),
      .KEY_W      (KEY_W)
  ) u_sorter (
      .clk               (clk),
      .rst_n             (rst_n),
      .cand_sorter_valid (valid),
      .cand_sorter_first (first),
      .cand_sorter_last  (last),
      .cand_sorter_slots (slots),
      .sorter_framer_list(list),
      .sorter_framer_done(done)
  );

  // The candidate builder presents the maxima of one row in column order, and each row with a
  // maximum lies below every row listed since the first row of the tick.
  always_comb begin
    for (int a = 0; a < NUM_INPUTS; a++) begin
      for (int b = a + 1; b < NUM_INPUTS; b++) begin
        if (slot_valid[a] && slot_valid[b]) begin
          assume (slot_col[a] < slot_col[b]);
        end
      end
    end
    if (valid && !first && listed_row_valid && (slot_valid != '0)) begin
      assume (row > listed_row);
    end
  end

  // reference, one candidate at a time
  always_comb begin
    expected_next = first ? list_t'('0) : expected;
    for (int j = 0; j < NUM_INPUTS; j++) begin
      expected_next = insert(expected_next, slots[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected         <= '0;
      merged           <= 1'b0;
      listed_row_valid <= 1'b0;
      listed_row       <= '0;
      done_expected    <= 1'b0;
    end else begin
      if (valid) begin
        expected <= expected_next;
        merged   <= 1'b1;
        if (slot_valid != '0) begin
          listed_row_valid <= 1'b1;
          listed_row       <= row;
        end else if (first) begin
          listed_row_valid <= 1'b0;
        end
      end
      done_expected <= valid && last;
    end
  end

  // the list is the reference list, with empty places zero once a row was merged
  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < LIST_LENGTH; k++) begin
        assert (list[k].valid == expected[k].valid);
        if (merged || expected[k].valid) begin
          assert (list[k] == expected[k]);
        end
      end
      assert (done == done_expected);
    end
  end

  // invariants that make the property inductive
  always_comb begin
    if (rst_n) begin
      if (!merged) begin
        assert (expected == '0);
      end
      for (int k = 0; k < LIST_LENGTH; k++) begin
        if (!expected[k].valid) begin
          assert (expected[k] == '0);
        end else begin
          assert (listed_row_valid && (expected[k].row <= listed_row));
        end
        if (k > 0 && expected[k].valid) begin
          assert (expected[k-1].valid && ahead(expected[k-1], expected[k]));
        end
        if (merged) begin
          assert (u_sorter.list_s2[k] == expected[k]);
        end
      end
    end
  end

  // reachability
  always_comb begin
    if (started && rst_n) begin
      cover (valid && !first && (slot_valid == '1) && expected[LIST_LENGTH-1].valid &&
             (slot_value[0] == expected[0].value));
      cover (valid && first && expected[LIST_LENGTH-1].valid);
    end
  end

endmodule
