module wv_sorter_checker
  import wv_pkg::*;
#(
    parameter type         slot_t      = cand_t,
    parameter int unsigned LIST_LENGTH = LIST_LEN,
    parameter int unsigned NUM_INPUTS  = NUM_PAIRS,
    parameter int unsigned KEY_W       = J_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cand_sorter_valid,
    input logic                    cand_sorter_first,
    input logic                    cand_sorter_last,
    input slot_t [ NUM_INPUTS-1:0] cand_sorter_slots,
    input slot_t [LIST_LENGTH-1:0] sorter_framer_list,
    input logic                    sorter_framer_done
);

  localparam int unsigned COUNT_W = $clog2(LIST_LENGTH + NUM_INPUTS + 1);

  slot_t [LIST_LENGTH-1:0] old_q;
  slot_t [ NUM_INPUTS-1:0] new_q;
  logic                    merged_q;

  logic                    sorted;
  logic                    empty_places_zero;
  logic                    count_kept;
  logic                    none_invented;
  logic                    none_duplicated;
  logic                    none_lost;
  logic                    slots_one_row;
  logic                    slots_in_column_order;
  logic                    slots_after_list;

  // spec order: value descending, then lower row, then lower column
  function automatic logic ahead(input slot_t a, input slot_t b);
    if (a.value[KEY_W-1:0] != b.value[KEY_W-1:0]) begin
      return a.value[KEY_W-1:0] > b.value[KEY_W-1:0];
    end
    if (a.row != b.row) begin
      return a.row < b.row;
    end
    return a.col < b.col;
  endfunction

  function automatic logic listed(input slot_t x, input slot_t [LIST_LENGTH-1:0] list);
    for (int k = 0; k < LIST_LENGTH; k++) begin
      if (list[k].valid && (list[k] == x)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // inputs of each merge, checked against the list one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merged_q <= 1'b0;
    end else begin
      merged_q <= cand_sorter_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_sorter_valid) begin
      for (int i = 0; i < LIST_LENGTH; i++) begin
        if (cand_sorter_first || !sorter_framer_list[i].valid) begin
          old_q[i] <= '0;
        end else begin
          old_q[i] <= sorter_framer_list[i];
        end
      end
      new_q <= cand_sorter_slots;
    end
  end

  always_comb begin
    sorted = 1'b1;
    empty_places_zero = 1'b1;
    for (int k = 0; k + 1 < LIST_LENGTH; k++) begin
      if (sorter_framer_list[k+1].valid && !(sorter_framer_list[k].valid && ahead(
              sorter_framer_list[k], sorter_framer_list[k+1]
          ))) begin
        sorted = 1'b0;
      end
    end
    for (int k = 0; k < LIST_LENGTH; k++) begin
      if (!sorter_framer_list[k].valid && (sorter_framer_list[k] != '0)) begin
        empty_places_zero = 1'b0;
      end
    end
  end

  always_comb begin
    logic [COUNT_W-1:0] offered;
    logic [COUNT_W-1:0] kept;
    offered = '0;
    kept = '0;
    none_invented = 1'b1;
    none_duplicated = 1'b1;
    none_lost = 1'b1;
    for (int i = 0; i < LIST_LENGTH; i++) begin
      offered = offered + COUNT_W'(old_q[i].valid);
      if (old_q[i].valid && !listed(
              old_q[i], sorter_framer_list
          ) && !(sorter_framer_list[LIST_LENGTH-1].valid && ahead(
              sorter_framer_list[LIST_LENGTH-1], old_q[i]
          ))) begin
        none_lost = 1'b0;
      end
    end
    for (int j = 0; j < NUM_INPUTS; j++) begin
      offered = offered + COUNT_W'(new_q[j].valid);
      if (new_q[j].valid && !listed(
              new_q[j], sorter_framer_list
          ) && !(sorter_framer_list[LIST_LENGTH-1].valid && ahead(
              sorter_framer_list[LIST_LENGTH-1], new_q[j]
          ))) begin
        none_lost = 1'b0;
      end
    end
    for (int k = 0; k < LIST_LENGTH; k++) begin
      logic found;
      kept  = kept + COUNT_W'(sorter_framer_list[k].valid);
      found = 1'b0;
      for (int i = 0; i < LIST_LENGTH; i++) begin
        found |= old_q[i].valid && (old_q[i] == sorter_framer_list[k]);
      end
      for (int j = 0; j < NUM_INPUTS; j++) begin
        found |= new_q[j].valid && (new_q[j] == sorter_framer_list[k]);
      end
      if (sorter_framer_list[k].valid && !found) begin
        none_invented = 1'b0;
      end
      for (int m = k + 1; m < LIST_LENGTH; m++) begin
        if (sorter_framer_list[k].valid && (sorter_framer_list[k] == sorter_framer_list[m])) begin
          none_duplicated = 1'b0;
        end
      end
    end
    count_kept = kept == ((offered > COUNT_W'(LIST_LENGTH)) ? COUNT_W'(LIST_LENGTH) : offered);
  end

  // what the merge relies on from its source
  always_comb begin
    slots_one_row = 1'b1;
    slots_in_column_order = 1'b1;
    slots_after_list = 1'b1;
    for (int a = 0; a < NUM_INPUTS; a++) begin
      for (int b = a + 1; b < NUM_INPUTS; b++) begin
        if (cand_sorter_slots[a].valid && cand_sorter_slots[b].valid) begin
          if (cand_sorter_slots[a].row != cand_sorter_slots[b].row) begin
            slots_one_row = 1'b0;
          end
          if (cand_sorter_slots[a].col >= cand_sorter_slots[b].col) begin
            slots_in_column_order = 1'b0;
          end
        end
      end
      for (int i = 0; i < LIST_LENGTH; i++) begin
        if (cand_sorter_slots[a].valid && sorter_framer_list[i].valid &&
            (cand_sorter_slots[a].row <= sorter_framer_list[i].row)) begin
          slots_after_list = 1'b0;
        end
      end
    end
  end

  a_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) sorted)
  else $error("sorter list out of order");

  a_empty_places_zero :
  assert property (@(posedge clk) disable iff (!rst_n) merged_q |-> empty_places_zero)
  else $error("sorter empty place not zero");

  a_count_kept :
  assert property (@(posedge clk) disable iff (!rst_n) merged_q |-> count_kept)
  else $error("sorter kept the wrong number of entries");

  a_none_invented :
  assert property (@(posedge clk) disable iff (!rst_n) merged_q |-> none_invented)
  else $error("sorter list holds an entry that was never offered");

  a_none_duplicated :
  assert property (@(posedge clk) disable iff (!rst_n) merged_q |-> none_duplicated)
  else $error("sorter list holds an entry twice");

  a_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n) merged_q |-> none_lost)
  else $error("sorter dropped an entry that belongs in the list");

  a_unchanged_between_merges :
  assert property (@(posedge clk) disable iff (!rst_n) !cand_sorter_valid |=> $stable(
      sorter_framer_list
  ))
  else $error("sorter list changed without a merge");

  a_done :
  assert property (@(posedge clk) disable iff (!rst_n) sorter_framer_done == $past(
      cand_sorter_valid && cand_sorter_last
  ))
  else $error("sorter done not one cycle after the last merge");

  a_slots_one_row :
  assert property (@(posedge clk) disable iff (!rst_n) cand_sorter_valid |-> slots_one_row)
  else $error("sorter slots of one merge come from different rows");

  a_slots_in_column_order :
  assert property (@(posedge clk) disable iff (!rst_n) cand_sorter_valid |-> slots_in_column_order)
  else $error("sorter slots not in column order");

  a_slots_after_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_sorter_valid && !cand_sorter_first |-> slots_after_list)
  else $error("sorter slots not below the rows already listed");

  // reference list since the first row, one candidate inserted at a time
  typedef slot_t [LIST_LENGTH-1:0] list_t;

  list_t reference_q;
  list_t reference_next;
  logic  reference_match;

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

  always_comb begin
    reference_next = cand_sorter_first ? list_t'('0) : reference_q;
    for (int j = 0; j < NUM_INPUTS; j++) begin
      reference_next = insert(reference_next, cand_sorter_slots[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q <= '0;
    end else if (cand_sorter_valid) begin
      reference_q <= reference_next;
    end
  end

  always_comb begin
    reference_match = 1'b1;
    for (int k = 0; k < LIST_LENGTH; k++) begin
      if ((sorter_framer_list[k].valid != reference_q[k].valid) ||
          (reference_q[k].valid && (sorter_framer_list[k] != reference_q[k]))) begin
        reference_match = 1'b0;
      end
    end
  end

  a_matches_reference :
  assert property (@(posedge clk) disable iff (!rst_n) reference_match)
  else $error("sorter list is not the top %0d of the candidates since the first row", LIST_LENGTH);

endmodule

bind wv_sorter wv_sorter_checker #(
    .slot_t     (slot_t),
    .LIST_LENGTH(LIST_LENGTH),
    .NUM_INPUTS (NUM_INPUTS),
    .KEY_W      (KEY_W)
) u_sorter_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .cand_sorter_valid (cand_sorter_valid),
    .cand_sorter_first (cand_sorter_first),
    .cand_sorter_last  (cand_sorter_last),
    .cand_sorter_slots (cand_sorter_slots),
    .sorter_framer_list(sorter_framer_list),
    .sorter_framer_done(sorter_framer_done)
);
