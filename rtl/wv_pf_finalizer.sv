module wv_pf_finalizer
  import wv_pf_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          core_final_handoff_r22,
    input  object_t    [   NUM_OBJECTS-1:0]               core_final_objects_r22,
    input  logic       [   NUM_OBJECTS-1:0][LINKED_W-1:0] core_final_linked_r22,
    input  logic       [   NUM_OBJECTS-1:0][ ALPHA_W-1:0] core_final_alpha_r22,
    input  pass_cfg_t                                     core_final_cfg_r22,
    output logic                                          final_framer_valid,
    output logic       [OBJECT_INDEX_W-1:0]               final_framer_index,
    output candidate_t                                    final_framer_candidate
);

  localparam int unsigned PEAK_W = (G_W > LINKED_W) ? G_W : LINKED_W;
  localparam int unsigned SUM_W = PEAK_W + $clog2(NUM_EG);
  localparam int unsigned DIFF_W = ((J_W > PEAK_W) ? J_W : PEAK_W) + 1;
  localparam int unsigned EG_INDEX_W = $clog2(NUM_EG);
  localparam int unsigned WINDOW_HALF = 2;
  localparam int unsigned WINDOW_W = ROW_W + 1;
  localparam int unsigned SLOPE_SHIFT = 4;
  localparam int unsigned SCALED_W = CODE_W + SLOPE_W;
  localparam int unsigned WEIGHT_FRAC_W = $clog2(WEIGHT_ONE);
  localparam int unsigned DIGIT_W = WEIGHT_FRAC_W / 2;
  localparam int unsigned HIGH_DIGIT_W = DIGIT_W + 1;
  localparam int unsigned LOW_PRODUCT_W = NEUTRAL_PT_W + DIGIT_W;
  localparam int unsigned HIGH_PRODUCT_W = NEUTRAL_PT_W + HIGH_DIGIT_W;
  localparam int unsigned PRODUCT_W = NEUTRAL_PT_W + WEIGHT_FRAC_W;
  localparam logic [OBJECT_INDEX_W-1:0] FIRST_OBJECT = '0;
  localparam logic [OBJECT_INDEX_W-1:0] LAST_OBJECT = OBJECT_INDEX_W'(NUM_OBJECTS - 1);
  localparam logic [OBJECT_INDEX_W-1:0] FIRST_EG = OBJECT_INDEX_W'(EG_FIRST);
  localparam logic [OBJECT_INDEX_W-1:0] LAST_JET = OBJECT_INDEX_W'(EG_FIRST - 1);
  localparam logic [CAND_PT_W-1:0] CAND_PT_MAX = '1;
  localparam logic [1:0] POS_CENTRE = 2'd2;

  if (RESIDUAL_W < SUM_W + 2) begin : g_residual_check
    $error("RESIDUAL_W is too narrow for %0d clusters", NUM_EG);
  end

  typedef struct packed {
    logic [LINKED_W-1:0] linked;
    logic [ALPHA_W-1:0]  alpha;
  } object_sums_t;

  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [J_W-1:0]   energy;
  } jet_t;

  // peak is max(G, linked pT), so the cluster's own residual is peak - linked pT
  typedef struct packed {
    logic              valid;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic [PEAK_W-1:0] peak;
  } eg_t;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } place_t;

  typedef struct packed {
    logic                    puppi_en;
    logic [CODE_W-1:0]       alpha_zero_neutral;
    logic [SLOPE_W-1:0]      slope_neutral;
    logic [CODE_W-1:0]       alpha_zero_photon;
    logic [SLOPE_W-1:0]      slope_photon;
    logic [NEUTRAL_PT_W-1:0] neutral_pt_min;
    logic [NEUTRAL_PT_W-1:0] photon_pt_min;
    logic [NEUTRAL_PT_W-1:0] out_pt_min;
  } final_cfg_t;

  object_sums_t [NUM_OBJECTS-1:0] copy_sums;
  jet_t [NUM_JETS-1:0] copy_jets;
  eg_t [NUM_EG-1:0] copy_eg;
  final_cfg_t copy_cfg;
  logic [$bits(pass_cfg_t)-$bits(final_cfg_t)-1:0] cfg_unused;
  logic [NUM_EG-1:0] eg_energy_unused;

  logic puppi_en_r24;
  logic [SLOPE_W-1:0] slope_photon_r24;
  logic [NEUTRAL_PT_W-1:0] photon_pt_min_r25;
  logic [NEUTRAL_PT_W-1:0] out_pt_min_r27;

  logic active_r23;
  logic [OBJECT_INDEX_W-1:0] object_r23;

  place_t window_jet_r22;
  place_t [NUM_EG-1:0] window_eg_r22;
  logic [NUM_EG-1:0] window_eg_valid_r22;
  logic next_is_jet_r22;
  logic [NUM_EG-1:0] covered_next_r22;
  logic [NUM_EG-1:0] covered_r23;

  logic is_eg_r23;
  jet_t jet_r23;
  eg_t eg_r23;
  logic [EG_INDEX_W:0][NUM_EG-1:0][SUM_W-1:0] eg_terms_r23;
  logic [SUM_W-1:0] eg_sum_r23;
  logic [J_W-1:0] energy_r23;
  logic [DIFF_W-1:0] own_diff_r23;
  logic [CODE_W-1:0] code_r23;
  logic [CODE_W-1:0] alpha_zero_r23;
  logic [CODE_W-1:0] code_delta_r23;

  logic valid_r24;
  logic [OBJECT_INDEX_W-1:0] index_r24;
  logic object_valid_r24;
  place_t place_r24;
  logic [DIFF_W-1:0] own_diff_r24;
  logic [SUM_W-1:0] eg_sum_r24;
  logic [CODE_W-1:0] code_delta_r24;
  logic [RESIDUAL_W-1:0] residual_full_r24;
  logic [NEUTRAL_PT_W-1:0] residual_r24;
  logic [SLOPE_W-1:0] slope_r24;
  logic [SCALED_W-1:0] scaled_r24;
  logic [WEIGHT_W-1:0] weight_r24;

  logic valid_r25;
  logic [OBJECT_INDEX_W-1:0] index_r25;
  logic object_valid_r25;
  place_t place_r25;
  logic [NEUTRAL_PT_W-1:0] residual_r25;
  logic [WEIGHT_W-1:0] weight_r25;
  logic [NEUTRAL_PT_W-1:0] pt_min_r25;
  logic [HIGH_DIGIT_W-1:0] high_digit_r25;

  logic valid_r26;
  logic [OBJECT_INDEX_W-1:0] index_r26;
  logic eligible_r26;
  place_t place_r26;
  logic [LOW_PRODUCT_W-1:0] low_product_r26;
  logic [HIGH_PRODUCT_W-1:0] high_product_r26;
  logic [NEUTRAL_PT_W-1:0] weighted_r26;

  logic valid_r27;
  logic [OBJECT_INDEX_W-1:0] index_r27;
  logic eligible_r27;
  place_t place_r27;
  logic [NEUTRAL_PT_W-1:0] weighted_r27;
  candidate_t candidate_r27;

  // own copy of the pass
  // The chains shift every cycle, so their heads hold object i in p + 23 + i. Their last
  // entries take the ports in every cycle, because they are only read after a hand-off.
  always_ff @(posedge clk) begin
    for (int object = 0; object < NUM_OBJECTS - 1; object++) begin
      copy_sums[object].linked <= core_final_handoff_r22 ? core_final_linked_r22[object] :
          copy_sums[object+1].linked;
      copy_sums[object].alpha <= core_final_handoff_r22 ? core_final_alpha_r22[object] :
          copy_sums[object+1].alpha;
    end
    copy_sums[NUM_OBJECTS-1].linked <= core_final_linked_r22[NUM_OBJECTS-1];
    copy_sums[NUM_OBJECTS-1].alpha  <= core_final_alpha_r22[NUM_OBJECTS-1];

    for (int jet = 0; jet < NUM_JETS - 1; jet++) begin
      copy_jets[jet] <= core_final_handoff_r22 ? jet_t'(core_final_objects_r22[jet]) :
          copy_jets[jet+1];
    end
    copy_jets[NUM_JETS-1] <= jet_t'(core_final_objects_r22[NUM_JETS-1]);
  end

  always_ff @(posedge clk) begin
    if (core_final_handoff_r22) begin
      for (int eg = 0; eg < NUM_EG; eg++) begin
        copy_eg[eg].valid <= core_final_objects_r22[EG_FIRST+eg].valid;
        copy_eg[eg].row <= core_final_objects_r22[EG_FIRST+eg].row;
        copy_eg[eg].col <= core_final_objects_r22[EG_FIRST+eg].col;
        copy_eg[eg].peak  <= (core_final_objects_r22[EG_FIRST+eg].energy[G_W-1:0] >
                              core_final_linked_r22[EG_FIRST+eg]) ?
            core_final_objects_r22[EG_FIRST+eg].energy[G_W-1:0] :
            core_final_linked_r22[EG_FIRST+eg];
      end

      copy_cfg.puppi_en           <= core_final_cfg_r22.puppi_en;
      copy_cfg.alpha_zero_neutral <= core_final_cfg_r22.alpha_zero_neutral;
      copy_cfg.slope_neutral      <= core_final_cfg_r22.slope_neutral;
      copy_cfg.alpha_zero_photon  <= core_final_cfg_r22.alpha_zero_photon;
      copy_cfg.slope_photon       <= core_final_cfg_r22.slope_photon;
      copy_cfg.neutral_pt_min     <= core_final_cfg_r22.neutral_pt_min;
      copy_cfg.photon_pt_min      <= core_final_cfg_r22.photon_pt_min;
      copy_cfg.out_pt_min         <= core_final_cfg_r22.out_pt_min;
    end
  end

  always_comb begin
    for (int eg = 0; eg < NUM_EG; eg++) begin
      eg_energy_unused[eg] = core_final_objects_r22[EG_FIRST+eg].energy[ENERGY_W-1];
    end
  end

  assign cfg_unused = {
    core_final_cfg_r22.out_lane_id,
    core_final_cfg_r22.dz_max,
    core_final_cfg_r22.quality_min,
    core_final_cfg_r22.r_em2,
    core_final_cfg_r22.r_had2,
    core_final_cfg_r22.r0_2,
    core_final_cfg_r22.rmin2,
    core_final_cfg_r22.track_pt_max,
    core_final_cfg_r22.ele_tol_shift
  };

  // settings read after the next hand-off
  // The next hand-off overwrites the copy in p + 38, while the clusters of this pass are in
  // stages 2 to 5 until p + 42. Each stage takes what it reads from then on when object 0
  // enters it.
  always_ff @(posedge clk) begin
    if (active_r23 && (object_r23 == FIRST_OBJECT)) begin
      puppi_en_r24     <= copy_cfg.puppi_en;
      slope_photon_r24 <= copy_cfg.slope_photon;
    end
    if (valid_r24 && (index_r24 == FIRST_OBJECT)) begin
      photon_pt_min_r25 <= copy_cfg.photon_pt_min;
    end
    if (valid_r26 && (index_r26 == FIRST_OBJECT)) begin
      out_pt_min_r27 <= copy_cfg.out_pt_min;
    end
  end

  // object sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_r23 <= 1'b0;
      object_r23 <= '0;
    end else if (core_final_handoff_r22) begin
      active_r23 <= 1'b1;
      object_r23 <= '0;
    end else if (active_r23) begin
      active_r23 <= object_r23 != LAST_OBJECT;
      object_r23 <= object_r23 + OBJECT_INDEX_W'(1);
    end
  end

  // jet windows, one cycle ahead
  // The clusters that a jet covers are found in the cycle before the jet enters stage 1,
  // from the hand-off ports for jet 0 and from the next chain entry for the others, which
  // keeps the window compare out of the adder tree's cycle.
  assign window_jet_r22.row = core_final_handoff_r22 ? core_final_objects_r22[0].row :
      copy_jets[1].row;
  assign window_jet_r22.col = core_final_handoff_r22 ? core_final_objects_r22[0].col :
      copy_jets[1].col;
  assign next_is_jet_r22 = core_final_handoff_r22 || (active_r23 && (object_r23 < LAST_JET));

  always_comb begin
    for (int eg = 0; eg < NUM_EG; eg++) begin
      window_eg_valid_r22[eg] = core_final_handoff_r22 ?
          core_final_objects_r22[EG_FIRST+eg].valid : copy_eg[eg].valid;
      window_eg_r22[eg].row = core_final_handoff_r22 ?
          core_final_objects_r22[EG_FIRST+eg].row : copy_eg[eg].row;
      window_eg_r22[eg].col = core_final_handoff_r22 ?
          core_final_objects_r22[EG_FIRST+eg].col : copy_eg[eg].col;
      covered_next_r22[eg] = next_is_jet_r22 && window_eg_valid_r22[eg] &&
          (WINDOW_W'(window_eg_r22[eg].row) + WINDOW_W'(WINDOW_HALF) >=
           WINDOW_W'(window_jet_r22.row)) &&
          (WINDOW_W'(window_jet_r22.row) + WINDOW_W'(WINDOW_HALF) >=
           WINDOW_W'(window_eg_r22[eg].row)) &&
          (WINDOW_W'(window_eg_r22[eg].col) + WINDOW_W'(WINDOW_HALF) >=
           WINDOW_W'(window_jet_r22.col)) &&
          (WINDOW_W'(window_jet_r22.col) + WINDOW_W'(WINDOW_HALF) >=
           WINDOW_W'(window_eg_r22[eg].col));
    end
  end

  always_ff @(posedge clk) begin
    covered_r23 <= covered_next_r22;
  end

  // stage 1: cluster sum over the jet window, own difference and alpha code
  assign is_eg_r23 = object_r23 >= FIRST_EG;
  assign jet_r23 = copy_jets[0];
  assign eg_r23 = copy_eg[object_r23[EG_INDEX_W-1:0]];

  always_comb begin
    for (int eg = 0; eg < NUM_EG; eg++) begin
      eg_terms_r23[0][eg] = covered_r23[eg] ? SUM_W'(copy_eg[eg].peak) : '0;
    end
  end

  // balanced adder tree, so the carries of its levels overlap
  for (genvar level = 1; level <= EG_INDEX_W; level++) begin : g_sum_level
    for (genvar node = 0; node < (NUM_EG >> level); node++) begin : g_sum_node
      assign eg_terms_r23[level][node] = eg_terms_r23[level-1][2*node] +
          eg_terms_r23[level-1][2*node+1];
    end
  end

  assign eg_sum_r23   = eg_terms_r23[EG_INDEX_W][0];

  assign energy_r23   = is_eg_r23 ? J_W'(eg_r23.peak) : jet_r23.energy;
  assign own_diff_r23 = DIFF_W'(energy_r23) - DIFF_W'(copy_sums[0].linked);

  wv_pf_float_code u_float_code (
      .alpha(copy_sums[0].alpha),
      .code (code_r23)
  );

  assign alpha_zero_r23 = is_eg_r23 ? copy_cfg.alpha_zero_photon : copy_cfg.alpha_zero_neutral;
  assign code_delta_r23 = (code_r23 > alpha_zero_r23) ? code_r23 - alpha_zero_r23 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r24 <= 1'b0;
    end else begin
      valid_r24 <= active_r23;
    end
  end

  always_ff @(posedge clk) begin
    index_r24 <= object_r23;
    object_valid_r24 <= is_eg_r23 ? eg_r23.valid : jet_r23.valid;
    place_r24.row <= is_eg_r23 ? eg_r23.row : jet_r23.row;
    place_r24.col <= is_eg_r23 ? eg_r23.col : jet_r23.col;
    own_diff_r24 <= own_diff_r23;
    eg_sum_r24 <= eg_sum_r23;
    code_delta_r24 <= code_delta_r23;
  end

  // stage 2: residual and weight
  assign residual_full_r24 = RESIDUAL_W'($signed(own_diff_r24)) - RESIDUAL_W'(eg_sum_r24);
  assign residual_r24 = residual_full_r24[RESIDUAL_W-1] ? '0 : residual_full_r24[NEUTRAL_PT_W-1:0];

  assign slope_r24 = (index_r24 >= FIRST_EG) ? slope_photon_r24 : copy_cfg.slope_neutral;
  assign scaled_r24 = SCALED_W'(code_delta_r24) * SCALED_W'(slope_r24);

  always_comb begin
    weight_r24 = WEIGHT_W'(WEIGHT_ONE);
    if (puppi_en_r24 && ((scaled_r24 >> SLOPE_SHIFT) < SCALED_W'(WEIGHT_ONE))) begin
      weight_r24 = WEIGHT_W'(scaled_r24 >> SLOPE_SHIFT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r25 <= 1'b0;
    end else begin
      valid_r25 <= valid_r24;
    end
  end

  always_ff @(posedge clk) begin
    index_r25        <= index_r24;
    object_valid_r25 <= object_valid_r24;
    place_r25        <= place_r24;
    residual_r25     <= residual_r24;
    weight_r25       <= weight_r24;
  end

  // stage 3: pT threshold and the two halves of residual x weight
  // The weight is split into base-16 digits. A weight of 256 has both low digits clear, so
  // it is taken as a high digit of 16.
  assign pt_min_r25 = (index_r25 >= FIRST_EG) ? photon_pt_min_r25 : copy_cfg.neutral_pt_min;
  assign high_digit_r25 = weight_r25[WEIGHT_FRAC_W] ? HIGH_DIGIT_W'(1 << DIGIT_W) :
      HIGH_DIGIT_W'(weight_r25[WEIGHT_FRAC_W-1:DIGIT_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r26 <= 1'b0;
    end else begin
      valid_r26 <= valid_r25;
    end
  end

  always_ff @(posedge clk) begin
    index_r26        <= index_r25;
    eligible_r26     <= object_valid_r25 && (residual_r25 >= pt_min_r25);
    place_r26        <= place_r25;
    low_product_r26  <= LOW_PRODUCT_W'(residual_r25) * LOW_PRODUCT_W'(weight_r25[DIGIT_W-1:0]);
    high_product_r26 <= HIGH_PRODUCT_W'(residual_r25) * HIGH_PRODUCT_W'(high_digit_r25);
  end

  // stage 4: weighted pT
  assign weighted_r26 = NEUTRAL_PT_W'(((PRODUCT_W'(high_product_r26) << DIGIT_W) +
                                       PRODUCT_W'(low_product_r26)) >> WEIGHT_FRAC_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r27 <= 1'b0;
    end else begin
      valid_r27 <= valid_r26;
    end
  end

  always_ff @(posedge clk) begin
    index_r27    <= index_r26;
    eligible_r27 <= eligible_r26;
    place_r27    <= place_r26;
    weighted_r27 <= weighted_r26;
  end

  // stage 5: output threshold, saturation and candidate fields
  always_comb begin
    candidate_r27 = '0;
    if (eligible_r27 && (weighted_r27 >= out_pt_min_r27)) begin
      candidate_r27.kind = (index_r27 >= FIRST_EG) ? TYPE_PHOTON : TYPE_NEUTRAL_HADRON;
      candidate_r27.eta = {place_r27.col, POS_CENTRE};
      candidate_r27.phi = {place_r27.row, POS_CENTRE};
      candidate_r27.pt = (weighted_r27 > NEUTRAL_PT_W'(CAND_PT_MAX)) ? CAND_PT_MAX :
          weighted_r27[CAND_PT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_framer_valid <= 1'b0;
    end else begin
      final_framer_valid <= valid_r27;
    end
  end

  always_ff @(posedge clk) begin
    final_framer_index     <= index_r27;
    final_framer_candidate <= candidate_r27;
  end

endmodule
