module wv_pf_link_checker
  import wv_pf_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                core_link_valid_r5,
    input logic                                                core_link_valid_r6,
    input logic                                                core_link_first_r6,
    input logic         [   NUM_OBJECTS-1:0][       DR2_W-1:0] pair_link_dr2_r3,
    input logic         [   NUM_OBJECTS-1:0]                   pair_link_candidate_r3,
    input logic         [        NUM_EG-1:0][         G_W-1:0] core_link_energy_r5,
    input logic         [     ELE_TOL_W-1:0]                   core_link_ele_tol_shift_r6,
    input logic         [               1:0]                   found_r5,
    input logic         [               1:0][KIND_INDEX_W-1:0] index_r5,
    input logic                                                linked_r5,
    input logic         [OBJECT_INDEX_W-1:0]                   object_r5,
    input logic                                                linked_r6,
    input logic         [          PT_W-1:0]                   pt_r6,
    input charged_out_t                                        link_core_charged_r7,
    input logic         [   NUM_OBJECTS-1:0][    LINKED_W-1:0] link_core_linked_r7
);

  localparam int unsigned SEARCH_DELAY = 2;
  localparam int unsigned GROUP_SIZE = NUM_JETS;

  logic   [1:0]                   found_reference_r3;
  logic   [1:0][KIND_INDEX_W-1:0] index_reference_r3;
  logic                           eg_link_r5;
  longint                         energy_r5;
  longint                         linked_total;

  // nearest candidate of each group by a plain scan, lower index first
  always_comb begin
    for (int group = 0; group < 2; group++) begin
      found_reference_r3[group] = 1'b0;
      index_reference_r3[group] = '0;
      for (int leaf = 0; leaf < GROUP_SIZE; leaf++) begin
        if (pair_link_candidate_r3[group*GROUP_SIZE+leaf] && (!found_reference_r3[group] ||
            pair_link_dr2_r3[group*GROUP_SIZE+leaf] <
            pair_link_dr2_r3[group*GROUP_SIZE+index_reference_r3[group]])) begin
          found_reference_r3[group] = 1'b1;
          index_reference_r3[group] = KIND_INDEX_W'(leaf);
        end
      end
    end
  end

  // energy of the linked cluster
  assign eg_link_r5 = linked_r5 && object_r5 >= OBJECT_INDEX_W'(EG_FIRST);
  assign energy_r5  = longint'(core_link_energy_r5[object_r5[KIND_INDEX_W-1:0]]);

  always_comb begin
    linked_total = 0;
    for (int object = 0; object < NUM_OBJECTS; object++) begin
      linked_total += longint'(link_core_linked_r7[object]);
    end
  end

  // nearest search
  for (genvar group = 0; group < 2; group++) begin : g_group
    a_found :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_link_valid_r5 |->
        found_r5[group] == $past(
        found_reference_r3[group], SEARCH_DELAY
    ))
    else $error("link search of group %0d finds a different answer", group);

    a_index :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_link_valid_r5 && found_r5[group] |->
        index_r5[group] == $past(
        index_reference_r3[group], SEARCH_DELAY
    ))
    else $error("link search of group %0d picks a different object", group);
  end

  // electron test, pT at most G + floor(G / 2^ELE_TOL_SHIFT)
  a_electron :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_core_charged_r7.valid && link_core_charged_r7.candidate.kind == TYPE_ELECTRON |->
      $past(
      eg_link_r5, SEARCH_DELAY
  ) && $past(
      longint'(pt_r6)
  ) <= $past(
      energy_r5, SEARCH_DELAY
  ) + ($past(
      energy_r5, SEARCH_DELAY
  ) >> $past(
      core_link_ele_tol_shift_r6
  )))
  else $error("electron that fails the E/p test or is not linked to a cluster");

  a_hadron_not_electron :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_core_charged_r7.valid && link_core_charged_r7.candidate.kind == TYPE_CHARGED_HADRON &&
      $past(
      eg_link_r5, SEARCH_DELAY
  ) |-> $past(
      longint'(pt_r6)
  ) > $past(
      energy_r5, SEARCH_DELAY
  ) + ($past(
      energy_r5, SEARCH_DELAY
  ) >> $past(
      core_link_ele_tol_shift_r6
  )))
  else $error("charged hadron linked to a cluster that passes the E/p test");

  // each track adds its pT to at most one linked sum
  a_linked_total :
  assert property (@(posedge clk) disable iff (!rst_n) core_link_valid_r6 |=>
      linked_total == ($past(
      core_link_first_r6
  ) ? 0 : $past(
      linked_total
  )) + ($past(
      linked_r6
  ) ? longint'($past(
      pt_r6
  )) : 0))
  else $error("linked pT total does not grow by the linked track's pT");

endmodule

bind wv_pf_link wv_pf_link_checker u_link_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .core_link_valid_r5        (core_link_valid_r5),
    .core_link_valid_r6        (core_link_valid_r6),
    .core_link_first_r6        (core_link_first_r6),
    .pair_link_dr2_r3          (pair_link_dr2_r3),
    .pair_link_candidate_r3    (pair_link_candidate_r3),
    .core_link_energy_r5       (core_link_energy_r5),
    .core_link_ele_tol_shift_r6(core_link_ele_tol_shift_r6),
    .found_r5                  (found_r5),
    .index_r5                  (index_r5),
    .linked_r5                 (linked_r5),
    .object_r5                 (object_r5),
    .linked_r6                 (linked_r6),
    .pt_r6                     (pt_r6),
    .link_core_charged_r7      (link_core_charged_r7),
    .link_core_linked_r7       (link_core_linked_r7)
);
