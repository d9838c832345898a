module wv_cover_sorter
  import wv_pkg::*;
#(
    parameter type         slot_t      = cand_t,
    parameter int unsigned LIST_LENGTH = LIST_LEN,
    parameter int unsigned NUM_INPUTS  = NUM_PAIRS,
    parameter int unsigned KEY_W       = J_W
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    cand_sorter_valid,
    input logic                                    cand_sorter_first,
    input logic                                    cand_sorter_last,
    input slot_t [ NUM_INPUTS-1:0]                 cand_sorter_slots,
    input logic  [LIST_LENGTH-1:0]                 old_valid_s1,
    input logic  [ NUM_INPUTS-1:0]                 new_valid_s1,
    input logic  [LIST_LENGTH-1:0][NUM_INPUTS-1:0] new_place_s1,
    input slot_t [LIST_LENGTH-1:0]                 list_s2,
    input logic  [LIST_LENGTH-1:0]                 list_valid_s2,
    input logic                                    done_s2
);

  logic tie_old_new;
  logic tie_in_row;
  logic new_placed;
  logic new_dropped;
  logic old_pushed_out;
  logic saturated_listed;

  always_comb begin
    tie_old_new = 1'b0;
    tie_in_row  = 1'b0;
    for (int j = 0; j < NUM_INPUTS; j++) begin
      for (int i = 0; i < LIST_LENGTH; i++) begin
        tie_old_new |= old_valid_s1[i] && new_valid_s1[j] &&
            list_s2[i].value[KEY_W-1:0] == cand_sorter_slots[j].value[KEY_W-1:0];
      end
      for (int b = j + 1; b < NUM_INPUTS; b++) begin
        tie_in_row |= new_valid_s1[j] && new_valid_s1[b] &&
            cand_sorter_slots[j].value[KEY_W-1:0] == cand_sorter_slots[b].value[KEY_W-1:0];
      end
    end
  end

  // a valid new slot that takes no place was beaten by a full list
  always_comb begin
    new_dropped = 1'b0;
    for (int j = 0; j < NUM_INPUTS; j++) begin
      logic placed;
      placed = 1'b0;
      for (int k = 0; k < LIST_LENGTH; k++) begin
        placed |= new_place_s1[k][j];
      end
      new_dropped |= new_valid_s1[j] && !placed;
    end
    new_placed = |(new_place_s1 &{LIST_LENGTH{new_valid_s1}});
  end

  always_comb begin
    saturated_listed = 1'b0;
    for (int place = 0; place < LIST_LENGTH; place++) begin
      saturated_listed |= list_valid_s2[place] && list_s2[place].sat;
    end
  end

  assign old_pushed_out = old_valid_s1[LIST_LENGTH-1] && new_placed;

  // list positions, at the full size only
  if (LIST_LENGTH == LIST_LEN && NUM_INPUTS == NUM_PAIRS) begin : g_full
    covergroup cg_sorter_insert with function sample (int unsigned place);
      cp_place: coverpoint place {bins at[] = {[0 : LIST_LEN - 1]};}
    endgroup

    cg_sorter_insert insert_cover = new();

    always @(posedge clk) begin
      if (rst_n && cand_sorter_valid) begin
        for (int place = 0; place < LIST_LENGTH; place++) begin
          if (|(new_place_s1[place] & new_valid_s1)) insert_cover.sample(place);
        end
      end
    end

    c_first_row_into_full_list :
    cover property (@(posedge clk) disable iff (!rst_n)
        cand_sorter_valid && cand_sorter_first && &new_valid_s1);
  end

  // saturated tower in a listed jet
  if (KEY_W == J_W && LIST_LENGTH == LIST_LEN) begin : g_jet
    c_saturated_jet_listed :
    cover property (@(posedge clk) disable iff (!rst_n) done_s2 && saturated_listed);
  end

  // ties and a full list
  c_tie_old_new :
  cover property (@(posedge clk) disable iff (!rst_n) cand_sorter_valid && tie_old_new);

  c_tie_in_row :
  cover property (@(posedge clk) disable iff (!rst_n) cand_sorter_valid && tie_in_row);

  c_full_list :
  cover property (@(posedge clk) disable iff (!rst_n) cand_sorter_valid && &old_valid_s1);

  c_full_list_pushed_out :
  cover property (@(posedge clk) disable iff (!rst_n) cand_sorter_valid && old_pushed_out);

  c_full_list_new_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      cand_sorter_valid && &old_valid_s1 && new_dropped);

  c_empty_row :
  cover property (@(posedge clk) disable iff (!rst_n) cand_sorter_valid && !(|new_valid_s1));

  c_last_row :
  cover property (@(posedge clk) disable iff (!rst_n) cand_sorter_valid && cand_sorter_last);

endmodule

bind wv_sorter wv_cover_sorter #(
    .slot_t     (slot_t),
    .LIST_LENGTH(LIST_LENGTH),
    .NUM_INPUTS (NUM_INPUTS),
    .KEY_W      (KEY_W)
) u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .cand_sorter_valid(cand_sorter_valid),
    .cand_sorter_first(cand_sorter_first),
    .cand_sorter_last (cand_sorter_last),
    .cand_sorter_slots(cand_sorter_slots),
    .old_valid_s1     (old_valid_s1),
    .new_valid_s1     (new_valid_s1),
    .new_place_s1     (new_place_s1),
    .list_s2          (list_s2),
    .list_valid_s2    (list_valid_s2),
    .done_s2          (done_s2)
);
