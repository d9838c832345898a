module wv_pf_pass_core_checker
  import wv_pf_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input object_t      [NUM_OBJECTS-1:0]               front_core_objects,
    input pass_track_t                                  front_core_track_r1,
    input vertex_t                                      front_core_vertex,
    input pass_cfg_t                                    front_core_cfg,
    input charged_out_t                                 core_framer_charged_r7,
    input logic                                         core_ctrl_fake_r6,
    input logic                                         core_final_handoff_r22,
    input object_t      [NUM_OBJECTS-1:0]               core_final_objects_r22,
    input logic         [NUM_OBJECTS-1:0][LINKED_W-1:0] core_final_linked_r22,
    input logic         [NUM_OBJECTS-1:0][ ALPHA_W-1:0] core_final_alpha_r22,
    input pass_cfg_t                                    core_final_cfg_r22,
    input logic                                         assoc_core_valid_r2,
    input logic         [      PT2_W-1:0]               assoc_core_pt2_r2,
    input logic                                         assoc_core_first_r2,
    input logic                                         valid_r5,
    input logic                                         link_pair_keep_r5,
    input logic                                         first_r3,
    input logic                                         first_r4,
    input logic                                         first_r5,
    input logic                                         first_r6,
    input object_t      [NUM_OBJECTS-1:0]               objects_r2,
    input logic         [NUM_OBJECTS-1:0]               object_valid_r3,
    input logic         [      DR2_W-1:0]               rmin2_r3,
    input logic         [      DR2_W-1:0]               r0_2_r3,
    input logic         [      DR2_W-1:0]               r_em2_r3,
    input logic         [      DR2_W-1:0]               r_had2_r3,
    input logic         [     NUM_EG-1:0][     G_W-1:0] energy_r5,
    input logic         [  ELE_TOL_W-1:0]               ele_tol_shift_r6
);

  localparam int unsigned CHARGED_DELAY = STAGE_CHARGED_OUT - STAGE_READER_OUT;
  localparam int unsigned FAKE_DELAY = STAGE_FAKE - STAGE_READER_OUT;
  localparam int unsigned HANDOFF_DELAY = HANDOFF_CYCLE - STAGE_READER_OUT;
  localparam int unsigned LAST_TRACK_DELAY = HANDOFF_CYCLE - STAGE_READER_OUT - NUM_TRACKS;
  localparam int unsigned PT_SAT_MAX = (1 << PT_SAT_W) - 1;
  localparam int unsigned CAND_PT_MAX = (1 << CAND_PT_W) - 1;

  track_t                                         track_r1;
  logic                                           track_valid_r1;
  logic                                           first_r1;
  logic                                           used_r1;
  int                                             dz_r1;
  logic                                           pv_r1;
  logic                                           over_max_r1;
  candidate_t                                     expected_fields_r1;
  longint                                         used_pt_sum;
  longint                                         linked_sum;

  logic        [HANDOFF_DELAY:1]                  first_line;
  logic                                           capture_slot;
  logic                                           handoff_slot;
  object_t     [            1:0][NUM_OBJECTS-1:0] objects_capture;
  pass_cfg_t   [            1:0]                  cfg_capture;
  object_t     [NUM_OBJECTS-1:0]                  objects_pass;
  pass_cfg_t                                      cfg_pass;
  logic        [NUM_OBJECTS-1:0]                  object_valid_pass;
  logic        [     NUM_EG-1:0][        G_W-1:0] energy_pass;


  int unsigned                                    settled_cycles;
  logic                                           settled;

  // own view of the track at the reader's output
  assign track_r1 = front_core_track_r1.track;
  assign track_valid_r1 = front_core_track_r1.valid;
  assign first_r1 = front_core_track_r1.valid && front_core_track_r1.first;
  assign used_r1 = track_valid_r1 && track_r1.valid &&
      track_r1.quality >= front_core_cfg.quality_min;
  assign dz_r1 = int'($signed(track_r1.z0)) - int'($signed(front_core_vertex.z));
  assign pv_r1 = used_r1 && (!front_core_vertex.valid ||
      (dz_r1 < 0 ? -dz_r1 : dz_r1) <= int'(front_core_cfg.dz_max));
  assign over_max_r1 = used_r1 && track_r1.pt > front_core_cfg.track_pt_max;

  always_comb begin
    expected_fields_r1 = '0;
    expected_fields_r1.charge = track_r1.charge;
    expected_fields_r1.phi = track_r1.phi;
    expected_fields_r1.eta = track_r1.eta;
    expected_fields_r1.pt = track_r1.pt > CAND_PT_MAX ? CAND_PT_W'(CAND_PT_MAX) :
        track_r1.pt[CAND_PT_W-1:0];
  end

  // pT of the used tracks of the pass on the reader's output, whole after the last track
  always_ff @(posedge clk) begin
    if (track_valid_r1) begin
      used_pt_sum <= (front_core_track_r1.first ? 0 : used_pt_sum) +
          (used_r1 ? longint'(track_r1.pt) : 0);
    end
  end

  always_comb begin
    linked_sum = 0;
    for (int object = 0; object < NUM_OBJECTS; object++) begin
      linked_sum += longint'(core_final_linked_r22[object]);
    end
  end

  // first-track line, and the objects and settings of the last two passes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_line   <= '0;
      capture_slot <= 1'b0;
      handoff_slot <= 1'b0;
    end else begin
      first_line <= {first_line[HANDOFF_DELAY-1:1], first_r1};
      if (first_r1) begin
        capture_slot <= !capture_slot;
      end
      if (core_final_handoff_r22) begin
        handoff_slot <= !handoff_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_r1) begin
      objects_capture[capture_slot] <= front_core_objects;
      cfg_capture[capture_slot] <= front_core_cfg;
    end
  end

  // the pass captured last, which is the pass of a first track in any stage up to stage 16
  assign objects_pass = objects_capture[!capture_slot];
  assign cfg_pass = cfg_capture[!capture_slot];

  always_comb begin
    for (int object = 0; object < NUM_OBJECTS; object++) begin
      object_valid_pass[object] = objects_pass[object].valid;
    end
    for (int cluster = 0; cluster < NUM_EG; cluster++) begin
      energy_pass[cluster] = objects_pass[EG_FIRST+cluster].energy[G_W-1:0];
    end
  end

  // $past reaches back before reset for the first cycles after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_cycles <= 0;
    end else if (settled_cycles <= HANDOFF_DELAY) begin
      settled_cycles <= settled_cycles + 1;
    end
  end

  assign settled = settled_cycles > HANDOFF_DELAY;

  // control outputs
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {core_framer_charged_r7.valid, core_ctrl_fake_r6, core_final_handoff_r22}
  ))
  else $error("pass core control output unknown");

  a_charged_known :
  assert property (@(posedge clk) disable iff (!rst_n) core_framer_charged_r7.valid |-> !$isunknown(
      core_framer_charged_r7
  ))
  else $error("charged candidate unknown while valid");

  a_handoff_known :
  assert property (@(posedge clk) disable iff (!rst_n) core_final_handoff_r22 |-> !$isunknown(
      {core_final_objects_r22, core_final_linked_r22, core_final_alpha_r22, core_final_cfg_r22}
  ))
  else $error("hand-off data unknown");

  // one charged candidate for every track, a fixed delay after the reader
  a_charged_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> core_framer_charged_r7.valid == $past(
      track_valid_r1, CHARGED_DELAY
  ))
  else $error("charged candidate not %0d cycles after its track", CHARGED_DELAY);

  a_charged_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && core_framer_charged_r7.valid |->
      core_framer_charged_r7.index == $past(
      front_core_track_r1.index, CHARGED_DELAY
  ))
  else $error("charged candidate index differs from its track's");

  // hand-off after the last track of each pass
  a_handoff_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_final_handoff_r22 == first_line[HANDOFF_DELAY])
  else $error("hand-off not %0d cycles after the first track", HANDOFF_DELAY);

  a_handoff_objects :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_final_handoff_r22 |-> core_final_objects_r22 == objects_capture[handoff_slot])
  else $error("hand-off objects are not those of the pass start");

  a_handoff_cfg :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_final_handoff_r22 |-> core_final_cfg_r22 == cfg_capture[handoff_slot])
  else $error("hand-off settings are not those of the pass");

  // stage copies hold the pass of the first track on its arrival and change only then
  a_copy_r2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      assoc_core_first_r2 |-> objects_r2 == objects_pass)
  else $error("object copy of stage 2 is not the pass's");

  a_copy_r3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_r3 |-> object_valid_r3 == object_valid_pass && rmin2_r3 == cfg_pass.rmin2 &&
      r0_2_r3 == cfg_pass.r0_2 && r_em2_r3 == cfg_pass.r_em2 && r_had2_r3 == cfg_pass.r_had2)
  else $error("stage 3 copy is not the pass's");

  a_copy_r5 :
  assert property (@(posedge clk) disable iff (!rst_n) first_r5 |-> energy_r5 == energy_pass)
  else $error("cluster energy copy of stage 5 is not the pass's");

  a_copy_r6 :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_r6 |-> ele_tol_shift_r6 == cfg_pass.ele_tol_shift)
  else $error("ELE_TOL_SHIFT copy of stage 6 is not the pass's");

  a_copy_r2_stable :
  assert property (@(posedge clk) !first_r1 |=> objects_r2 === $past(objects_r2))
  else $error("object copy of stage 2 changes without a first track");

  a_copy_r3_stable :
  assert property (@(posedge clk) !assoc_core_first_r2 |=>
      {object_valid_r3, rmin2_r3, r0_2_r3, r_em2_r3, r_had2_r3} ===
      $past(
      {object_valid_r3, rmin2_r3, r0_2_r3, r_em2_r3, r_had2_r3}
  ))
  else $error("stage 3 copy changes without a first track");

  a_copy_r5_stable :
  assert property (@(posedge clk) !first_r4 |=> energy_r5 === $past(energy_r5))
  else $error("cluster energy copy of stage 5 changes without a first track");

  a_copy_r6_stable :
  assert property (@(posedge clk) !first_r5 |=> ele_tol_shift_r6 === $past(ele_tol_shift_r6))
  else $error("ELE_TOL_SHIFT copy of stage 6 changes without a first track");

  a_handoff_copy_stable :
  assert property (@(posedge clk) !first_r6 |=>
      {core_final_objects_r22, core_final_cfg_r22} ===
      $past(
      {core_final_objects_r22, core_final_cfg_r22}
  ))
  else $error("hand-off copy changes without a first track");

  a_linked_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && core_final_handoff_r22 |-> linked_sum <= $past(
      used_pt_sum, LAST_TRACK_DELAY
  ))
  else $error("linked pT exceeds the pT of the pass's used tracks");

  // association
  a_pt2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && assoc_core_valid_r2 |-> int'(assoc_core_pt2_r2) == $past(
      (track_r1.pt > PT_SAT_MAX ? PT_SAT_MAX : int'(track_r1.pt)) ** 2
  ))
  else $error("pT squared wrong in the association stage");

  // fakes
  a_fake_track :
  assert property (@(posedge clk) disable iff (!rst_n) settled && core_ctrl_fake_r6 |-> $past(
      track_valid_r1 && over_max_r1, FAKE_DELAY
  ))
  else $error("fake for a track that is not used or not above TRACK_PT_MAX");

  a_fake_empty :
  assert property (@(posedge clk) disable iff (!rst_n) core_ctrl_fake_r6 |=>
      core_framer_charged_r7.valid && core_framer_charged_r7.candidate == '0)
  else $error("fake track gives a candidate");

  // PUPPI terms only from primary-vertex tracks that are not fakes
  a_keep :
  assert property (@(posedge clk) disable iff (!rst_n) settled && valid_r5 |=> $past(
      link_pair_keep_r5
  ) == ($past(
      pv_r1, FAKE_DELAY
  ) && !core_ctrl_fake_r6))
  else $error("PUPPI terms kept for a track that is pile-up, unused or a fake, or dropped");

  a_keep_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !valid_r5 |-> !link_pair_keep_r5)
  else $error("PUPPI keep bit set in a cycle without a track");

  // charged candidate contents
  a_unused_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && core_framer_charged_r7.valid && !$past(
      used_r1, CHARGED_DELAY
  ) |-> core_framer_charged_r7.candidate == '0)
  else $error("unused track gives a candidate");

  a_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && core_framer_charged_r7.valid && core_framer_charged_r7.candidate != '0 |->
      {core_framer_charged_r7.candidate.charge, core_framer_charged_r7.candidate.phi,
       core_framer_charged_r7.candidate.eta, core_framer_charged_r7.candidate.pt} ==
      $past(
      {expected_fields_r1.charge, expected_fields_r1.phi, expected_fields_r1.eta,
             expected_fields_r1.pt},
      CHARGED_DELAY
  ))
  else $error("charged candidate fields differ from its track's");

  a_kind_pile_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && core_framer_charged_r7.valid && core_framer_charged_r7.candidate != '0 |->
      (core_framer_charged_r7.candidate.kind == TYPE_CHARGED_PILE_UP) ==
      $past(
      used_r1 && !pv_r1, CHARGED_DELAY
  ))
  else $error("charged pile-up type does not follow the vertex test");

  a_kind_charged :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_framer_charged_r7.valid && core_framer_charged_r7.candidate != '0 |->
      core_framer_charged_r7.candidate.kind inside
      {TYPE_CHARGED_HADRON, TYPE_ELECTRON, TYPE_CHARGED_PILE_UP})
  else $error("charged candidate of a neutral type");

  a_empty_not_fake :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled && core_framer_charged_r7.valid && core_framer_charged_r7.candidate == '0 &&
      $past(
      used_r1, CHARGED_DELAY
  ) |-> $past(
      core_ctrl_fake_r6
  ))
  else $error("used track that is not a fake gives an empty candidate");

endmodule

bind wv_pf_pass_core wv_pf_pass_core_checker u_pass_core_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .front_core_objects    (front_core_objects),
    .front_core_track_r1   (front_core_track_r1),
    .front_core_vertex     (front_core_vertex),
    .front_core_cfg        (front_core_cfg),
    .core_framer_charged_r7(core_framer_charged_r7),
    .core_ctrl_fake_r6     (core_ctrl_fake_r6),
    .core_final_handoff_r22(core_final_handoff_r22),
    .core_final_objects_r22(core_final_objects_r22),
    .core_final_linked_r22 (core_final_linked_r22),
    .core_final_alpha_r22  (core_final_alpha_r22),
    .core_final_cfg_r22    (core_final_cfg_r22),
    .assoc_core_valid_r2   (assoc_core_valid_r2),
    .assoc_core_pt2_r2     (assoc_core_pt2_r2),
    .assoc_core_first_r2   (assoc_core_first_r2),
    .valid_r5              (valid_r5),
    .link_pair_keep_r5     (link_pair_keep_r5),
    .first_r3              (first_r3),
    .first_r4              (first_r4),
    .first_r5              (first_r5),
    .first_r6              (first_r6),
    .objects_r2            (objects_r2),
    .object_valid_r3       (object_valid_r3),
    .rmin2_r3              (rmin2_r3),
    .r0_2_r3               (r0_2_r3),
    .r_em2_r3              (r_em2_r3),
    .r_had2_r3             (r_had2_r3),
    .energy_r5             (energy_r5),
    .ele_tol_shift_r6      (ele_tol_shift_r6)
);
