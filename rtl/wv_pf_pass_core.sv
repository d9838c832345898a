module wv_pf_pass_core
  import wv_pf_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  object_t      [NUM_OBJECTS-1:0]               front_core_objects,
    input  pass_track_t                                  front_core_track_r1,
    input  vertex_t                                      front_core_vertex,
    input  pass_cfg_t                                    front_core_cfg,
    output charged_out_t                                 core_framer_charged_r7,
    output logic                                         core_ctrl_fake_r6,
    output logic                                         core_final_handoff_r22,
    output object_t      [NUM_OBJECTS-1:0]               core_final_objects_r22,
    output logic         [NUM_OBJECTS-1:0][LINKED_W-1:0] core_final_linked_r22,
    output logic         [NUM_OBJECTS-1:0][ ALPHA_W-1:0] core_final_alpha_r22,
    output pass_cfg_t                                    core_final_cfg_r22
);

  logic assoc_core_valid_r2;
  logic assoc_core_first_r2;
  logic [TRACK_INDEX_W-1:0] assoc_core_index_r2;
  logic assoc_core_used_r2;
  logic assoc_core_pv_r2;
  logic assoc_core_over_max_r2;
  logic [PT_W-1:0] assoc_core_pt_r2;
  logic [PT2_W-1:0] assoc_core_pt2_r2;
  logic [POS_W-1:0] assoc_core_eta_r2;
  logic [POS_W-1:0] assoc_core_phi_r2;
  logic assoc_core_charge_r2;

  logic valid_r3;
  logic valid_r4;
  logic valid_r5;
  logic valid_r6;
  logic first_r3;
  logic first_r4;
  logic first_r5;
  logic first_r6;
  logic [TRACK_INDEX_W-1:0] index_r3;
  logic [TRACK_INDEX_W-1:0] index_r4;
  logic [TRACK_INDEX_W-1:0] index_r5;
  logic [TRACK_INDEX_W-1:0] index_r6;
  logic [PT2_W-1:0] pt2_r3;
  logic [PT2_W-1:0] pt2_r4;

  object_t [NUM_OBJECTS-1:0] objects_r2;
  logic [NUM_OBJECTS-1:0] object_valid_r3;
  logic [DR2_W-1:0] rmin2_r3;
  logic [DR2_W-1:0] r0_2_r3;
  logic [DR2_W-1:0] r_em2_r3;
  logic [DR2_W-1:0] r_had2_r3;
  logic [NUM_EG-1:0][G_W-1:0] energy_r5;
  logic [ELE_TOL_W-1:0] ele_tol_shift_r6;

  logic [NUM_OBJECTS-1:0][DR2_W-1:0] pair_link_dr2_r3;
  logic [NUM_OBJECTS-1:0] pair_link_candidate_r3;
  logic link_pair_keep_r5;

  // association and pT squared
  wv_pf_assoc u_assoc (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .front_core_track_r1    (front_core_track_r1),
      .front_core_vertex      (front_core_vertex),
      .core_assoc_quality_min (front_core_cfg.quality_min),
      .core_assoc_dz_max      (front_core_cfg.dz_max),
      .core_assoc_track_pt_max(front_core_cfg.track_pt_max),
      .assoc_core_valid_r2    (assoc_core_valid_r2),
      .assoc_core_first_r2    (assoc_core_first_r2),
      .assoc_core_index_r2    (assoc_core_index_r2),
      .assoc_core_used_r2     (assoc_core_used_r2),
      .assoc_core_pv_r2       (assoc_core_pv_r2),
      .assoc_core_over_max_r2 (assoc_core_over_max_r2),
      .assoc_core_pt_r2       (assoc_core_pt_r2),
      .assoc_core_pt2_r2      (assoc_core_pt2_r2),
      .assoc_core_eta_r2      (assoc_core_eta_r2),
      .assoc_core_phi_r2      (assoc_core_phi_r2),
      .assoc_core_charge_r2   (assoc_core_charge_r2)
  );

  // track tag and pT squared down the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r3 <= 1'b0;
      valid_r4 <= 1'b0;
      valid_r5 <= 1'b0;
      valid_r6 <= 1'b0;
      first_r3 <= 1'b0;
      first_r4 <= 1'b0;
      first_r5 <= 1'b0;
      first_r6 <= 1'b0;
    end else begin
      valid_r3 <= assoc_core_valid_r2;
      valid_r4 <= valid_r3;
      valid_r5 <= valid_r4;
      valid_r6 <= valid_r5;
      first_r3 <= assoc_core_first_r2;
      first_r4 <= first_r3;
      first_r5 <= first_r4;
      first_r6 <= first_r5;
    end
  end

  always_ff @(posedge clk) begin
    if (assoc_core_valid_r2) begin
      index_r3 <= assoc_core_index_r2;
      pt2_r3   <= assoc_core_pt2_r2;
    end
    if (valid_r3) begin
      index_r4 <= index_r3;
      pt2_r4   <= pt2_r3;
    end
    if (valid_r4) begin
      index_r5 <= index_r4;
    end
    if (valid_r5) begin
      index_r6 <= index_r5;
    end
  end

  // Objects and settings are copied stage by stage, each in the cycle before the first track
  // of a pass reaches the stage, because with passes back to back the stages ahead still hold
  // the previous pass's last tracks.
  always_ff @(posedge clk) begin
    if (front_core_track_r1.valid && front_core_track_r1.first) begin
      objects_r2 <= front_core_objects;
    end
    if (assoc_core_first_r2) begin
      for (int object = 0; object < NUM_OBJECTS; object++) begin
        object_valid_r3[object] <= objects_r2[object].valid;
      end
      rmin2_r3  <= front_core_cfg.rmin2;
      r0_2_r3   <= front_core_cfg.r0_2;
      r_em2_r3  <= front_core_cfg.r_em2;
      r_had2_r3 <= front_core_cfg.r_had2;
    end
    if (first_r4) begin
      for (int cluster = 0; cluster < NUM_EG; cluster++) begin
        energy_r5[cluster] <= objects_r2[EG_FIRST+cluster].energy[G_W-1:0];
      end
    end
    if (first_r5) begin
      ele_tol_shift_r6 <= front_core_cfg.ele_tol_shift;
    end
  end

  // pair units
  for (genvar object = 0; object < NUM_OBJECTS; object++) begin : g_pair
    wv_pf_pair_unit u_pair_unit (
        .clk                      (clk),
        .core_pair_first_r6       (first_r6),
        .core_pair_eta_r2         (assoc_core_eta_r2),
        .core_pair_phi_r2         (assoc_core_phi_r2),
        .core_pair_row_r2         (objects_r2[object].row),
        .core_pair_column_r2      (objects_r2[object].col),
        .core_pair_object_valid_r3(object_valid_r3[object]),
        .core_pair_rmin2_r3       (rmin2_r3),
        .core_pair_r0_2_r3        (r0_2_r3),
        .core_pair_radius2_r3     (object < EG_FIRST ? r_had2_r3 : r_em2_r3),
        .core_pair_pt2_r4         (pt2_r4),
        .link_pair_keep_r5        (link_pair_keep_r5),
        .pair_link_dr2_r3         (pair_link_dr2_r3[object]),
        .pair_link_candidate_r3   (pair_link_candidate_r3[object]),
        .pair_core_alpha_r7       (core_final_alpha_r22[object])
    );
  end

  // link, fakes and charged candidates
  wv_pf_link u_link (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .core_link_valid_r2        (assoc_core_valid_r2),
      .core_link_valid_r3        (valid_r3),
      .core_link_valid_r4        (valid_r4),
      .core_link_valid_r5        (valid_r5),
      .core_link_valid_r6        (valid_r6),
      .core_link_first_r6        (first_r6),
      .core_link_index_r6        (index_r6),
      .core_link_used_r2         (assoc_core_used_r2),
      .core_link_pv_r2           (assoc_core_pv_r2),
      .core_link_over_max_r2     (assoc_core_over_max_r2),
      .core_link_pt_r2           (assoc_core_pt_r2),
      .core_link_eta_r2          (assoc_core_eta_r2),
      .core_link_phi_r2          (assoc_core_phi_r2),
      .core_link_charge_r2       (assoc_core_charge_r2),
      .pair_link_dr2_r3          (pair_link_dr2_r3),
      .pair_link_candidate_r3    (pair_link_candidate_r3),
      .core_link_energy_r5       (energy_r5),
      .core_link_ele_tol_shift_r6(ele_tol_shift_r6),
      .link_pair_keep_r5         (link_pair_keep_r5),
      .link_core_fake_r6         (core_ctrl_fake_r6),
      .link_core_charged_r7      (core_framer_charged_r7),
      .link_core_linked_r7       (core_final_linked_r22)
  );

  // The hand-off copy loads when the first track is in stage 6. With passes back to back the
  // next pass reloads it at the end of p + 22, the hand-off cycle, so the finalizer still sees
  // this pass's objects and settings.
  always_ff @(posedge clk) begin
    if (first_r6) begin
      core_final_objects_r22 <= objects_r2;
      core_final_cfg_r22     <= front_core_cfg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_final_handoff_r22 <= 1'b0;
    end else begin
      core_final_handoff_r22 <= valid_r6 && index_r6 == TRACK_INDEX_W'(NUM_TRACKS - 1);
    end
  end

endmodule
