module wv_cover_pf_link
  import wv_pf_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      core_link_valid_r3,
    input logic                                      used_r3,
    input logic         [NUM_OBJECTS-1:0][DR2_W-1:0] pair_link_dr2_r3,
    input logic         [NUM_OBJECTS-1:0]            pair_link_candidate_r3,
    input logic                                      core_link_valid_r5,
    input logic                                      linked_r5,
    input logic                                      odd_object_r5,
    input logic                                      core_link_valid_r6,
    input logic                                      linked_r6,
    input logic                                      cluster_r6,
    input logic                                      empty_r6,
    input logic                                      pile_up_r6,
    input logic         [       PT_W-1:0]            pt_r6,
    input logic         [          G_W:0]            limit_r6,
    input logic                                      link_core_fake_r6,
    input charged_out_t                              link_core_charged_r7
);

  localparam logic [PT_W-1:0] CAND_PT_MAX = PT_W'((1 << CAND_PT_W) - 1);

  logic        [DR2_W-1:0] nearest_cluster;
  logic        [DR2_W-1:0] nearest_jet;
  int unsigned             clusters_at_nearest;
  int unsigned             jets_at_nearest;
  logic                    charged_valid;
  cand_type_e              charged_kind;

  // how many link candidates of each kind share the smallest distance
  always_comb begin
    nearest_cluster = '1;
    nearest_jet = '1;
    for (int object = 0; object < NUM_OBJECTS; object++) begin
      if (pair_link_candidate_r3[object]) begin
        if (object >= EG_FIRST && pair_link_dr2_r3[object] < nearest_cluster) begin
          nearest_cluster = pair_link_dr2_r3[object];
        end
        if (object < EG_FIRST && pair_link_dr2_r3[object] < nearest_jet) begin
          nearest_jet = pair_link_dr2_r3[object];
        end
      end
    end
    clusters_at_nearest = 0;
    jets_at_nearest = 0;
    for (int object = 0; object < NUM_OBJECTS; object++) begin
      if (pair_link_candidate_r3[object]) begin
        if (object >= EG_FIRST && pair_link_dr2_r3[object] == nearest_cluster) begin
          clusters_at_nearest++;
        end
        if (object < EG_FIRST && pair_link_dr2_r3[object] == nearest_jet) begin
          jets_at_nearest++;
        end
      end
    end
  end

  assign charged_valid = link_core_charged_r7.valid;
  assign charged_kind  = link_core_charged_r7.candidate.kind;

  // ties in the link
  c_tie_two_clusters :
  cover property (@(posedge clk) disable iff (!rst_n)
      core_link_valid_r3 && used_r3 && clusters_at_nearest >= 2);

  c_tie_two_jets :
  cover property (@(posedge clk) disable iff (!rst_n)
      core_link_valid_r3 && used_r3 && clusters_at_nearest == 0 && jets_at_nearest >= 2);

  // a link won by the higher index of a pair of candidates
  c_link_to_odd_index :
  cover property (@(posedge clk) disable iff (!rst_n)
      core_link_valid_r5 && linked_r5 && odd_object_r5);

  // charged candidate types
  c_charged_empty :
  cover property (@(posedge clk) disable iff (!rst_n) charged_valid && charged_kind == TYPE_EMPTY);

  c_charged_hadron :
  cover property (@(posedge clk) disable iff (!rst_n)
      charged_valid && charged_kind == TYPE_CHARGED_HADRON);

  c_electron :
  cover property (@(posedge clk) disable iff (!rst_n) charged_valid && charged_kind == TYPE_ELECTRON);

  c_charged_pile_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      charged_valid && charged_kind == TYPE_CHARGED_PILE_UP);

  c_fake :
  cover property (@(posedge clk) disable iff (!rst_n) link_core_fake_r6);

  // electron tolerance at its edge and one above
  c_electron_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      core_link_valid_r6 && !empty_r6 && !pile_up_r6 && linked_r6 && cluster_r6 &&
      (G_W + 1)'(pt_r6) == limit_r6);

  c_hadron_above_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      core_link_valid_r6 && !empty_r6 && !pile_up_r6 && linked_r6 && cluster_r6 &&
      (G_W + 1)'(pt_r6) == limit_r6 + (G_W + 1)'(1));

  // candidate pT at the top of its field, and saturated to it
  c_charged_pt_top :
  cover property (@(posedge clk) disable iff (!rst_n)
      core_link_valid_r6 && !empty_r6 && pt_r6 == CAND_PT_MAX);

  c_charged_pt_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      core_link_valid_r6 && !empty_r6 && pt_r6 > CAND_PT_MAX);

endmodule

bind wv_pf_link wv_cover_pf_link u_cover (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .core_link_valid_r3    (core_link_valid_r3),
    .used_r3               (payload_r3.used),
    .pair_link_dr2_r3      (pair_link_dr2_r3),
    .pair_link_candidate_r3(pair_link_candidate_r3),
    .core_link_valid_r5    (core_link_valid_r5),
    .linked_r5             (linked_r5),
    .odd_object_r5         (object_r5[0]),
    .core_link_valid_r6    (core_link_valid_r6),
    .linked_r6             (linked_r6),
    .cluster_r6            (object_r6[EG_BIT]),
    .empty_r6              (empty_r6),
    .pile_up_r6            (pile_up_r6),
    .pt_r6                 (pt_r6),
    .limit_r6              (limit_r6),
    .link_core_fake_r6     (link_core_fake_r6),
    .link_core_charged_r7  (link_core_charged_r7)
);
