module wv_pf_link
  import wv_pf_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           core_link_valid_r2,
    input  logic                                           core_link_valid_r3,
    input  logic                                           core_link_valid_r4,
    input  logic                                           core_link_valid_r5,
    input  logic                                           core_link_valid_r6,
    input  logic                                           core_link_first_r6,
    input  logic         [TRACK_INDEX_W-1:0]               core_link_index_r6,
    input  logic                                           core_link_used_r2,
    input  logic                                           core_link_pv_r2,
    input  logic                                           core_link_over_max_r2,
    input  logic         [         PT_W-1:0]               core_link_pt_r2,
    input  logic         [        POS_W-1:0]               core_link_eta_r2,
    input  logic         [        POS_W-1:0]               core_link_phi_r2,
    input  logic                                           core_link_charge_r2,
    input  logic         [  NUM_OBJECTS-1:0][   DR2_W-1:0] pair_link_dr2_r3,
    input  logic         [  NUM_OBJECTS-1:0]               pair_link_candidate_r3,
    input  logic         [       NUM_EG-1:0][     G_W-1:0] core_link_energy_r5,
    input  logic         [    ELE_TOL_W-1:0]               core_link_ele_tol_shift_r6,
    output logic                                           link_pair_keep_r5,
    output logic                                           link_core_fake_r6,
    output charged_out_t                                   link_core_charged_r7,
    output logic         [  NUM_OBJECTS-1:0][LINKED_W-1:0] link_core_linked_r7
);

  localparam int unsigned NUM_GROUPS = 2;
  localparam int unsigned GROUP_JET = 0;
  localparam int unsigned GROUP_EG = 1;
  localparam int unsigned GROUP_SIZE = NUM_JETS;
  localparam int unsigned LEVEL1_NODES = GROUP_SIZE / 2;
  localparam int unsigned LEVEL2_NODES = GROUP_SIZE / 4;
  localparam int unsigned LIMIT_W = G_W + 1;
  localparam int unsigned EG_BIT = KIND_INDEX_W;
  localparam logic [PT_W-1:0] CAND_PT_MAX = PT_W'((1 << CAND_PT_W) - 1);

  typedef struct packed {
    logic                    found;
    logic [DR2_W-1:0]        dr2;
    logic [KIND_INDEX_W-1:0] index;
  } node_t;

  typedef struct packed {
    logic             used;
    logic             pv;
    logic             over_max;
    logic             charge;
    logic [POS_W-1:0] eta;
    logic [POS_W-1:0] phi;
    logic [PT_W-1:0]  pt;
  } payload_t;

  // the lower index is always the first argument, so it keeps a tie
  function automatic node_t nearer(input node_t low, input node_t high);
    if (high.found && (!low.found || high.dr2 < low.dr2)) begin
      return high;
    end
    return low;
  endfunction

  payload_t payload_r2;
  payload_t payload_r3;
  payload_t payload_r4;

  node_t [NUM_GROUPS-1:0][GROUP_SIZE-1:0] leaf_r3;
  node_t [NUM_GROUPS-1:0][LEVEL1_NODES-1:0] level1_r3;
  node_t [NUM_GROUPS-1:0][LEVEL2_NODES-1:0] level2_r3;
  node_t [NUM_GROUPS-1:0][LEVEL2_NODES-1:0] level2_r4;
  node_t [NUM_GROUPS-1:0] nearest_r4;
  logic linked_r4;
  logic fake_r4;
  logic [NUM_GROUPS-1:0] found_r5;
  logic [NUM_GROUPS-1:0][KIND_INDEX_W-1:0] index_r5;

  logic linked_r5;
  logic fake_r5;
  logic empty_r5;
  logic pile_up_r5;
  logic [PT_W-1:0] pt_r5;
  logic [POS_W-1:0] eta_r5;
  logic [POS_W-1:0] phi_r5;
  logic charge_r5;
  logic [OBJECT_INDEX_W-1:0] object_r5;

  logic linked_r6;
  logic [OBJECT_INDEX_W-1:0] object_r6;
  logic empty_r6;
  logic pile_up_r6;
  logic [G_W-1:0] energy_r6;
  logic [PT_W-1:0] pt_r6;
  logic [POS_W-1:0] eta_r6;
  logic [POS_W-1:0] phi_r6;
  logic charge_r6;
  logic [LIMIT_W-1:0] limit_r6;
  logic electron_r6;
  cand_type_e kind_r6;
  candidate_t candidate_r6;

  logic charged_valid_r7;
  logic [TRACK_INDEX_W-1:0] charged_index_r7;
  candidate_t charged_candidate_r7;

  // track fields
  assign payload_r2 = '{
          used: core_link_used_r2,
          pv: core_link_pv_r2,
          over_max: core_link_over_max_r2,
          charge: core_link_charge_r2,
          eta: core_link_eta_r2,
          phi: core_link_phi_r2,
          pt: core_link_pt_r2
      };

  always_ff @(posedge clk) begin
    if (core_link_valid_r2) begin
      payload_r3 <= payload_r2;
    end
    if (core_link_valid_r3) begin
      payload_r4 <= payload_r3;
    end
  end

  // nearest candidate of each group, two levels in stage 3 and one in stage 4
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    for (genvar leaf = 0; leaf < GROUP_SIZE; leaf++) begin : g_leaf
      assign leaf_r3[group][leaf] = '{
              found: pair_link_candidate_r3[group*GROUP_SIZE+leaf],
              dr2: pair_link_dr2_r3[group*GROUP_SIZE+leaf],
              index: KIND_INDEX_W'(leaf)
          };
    end

    for (genvar node = 0; node < LEVEL1_NODES; node++) begin : g_level1
      assign level1_r3[group][node] = nearer(leaf_r3[group][2*node], leaf_r3[group][2*node+1]);
    end

    for (genvar node = 0; node < LEVEL2_NODES; node++) begin : g_level2
      assign level2_r3[group][node] = nearer(level1_r3[group][2*node], level1_r3[group][2*node+1]);
    end

    assign nearest_r4[group] = nearer(level2_r4[group][0], level2_r4[group][1]);
  end

  always_ff @(posedge clk) begin
    if (core_link_valid_r3) begin
      level2_r4 <= level2_r3;
    end
    if (core_link_valid_r4) begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        found_r5[group] <= nearest_r4[group].found;
        index_r5[group] <= nearest_r4[group].index;
      end
    end
  end

  // Whether a track links is known from the found bits before the last compare, so fakes
  // and the PUPPI keep bit are registered here and reach the pair units straight from flops.
  assign linked_r4 = payload_r4.used && (nearest_r4[GROUP_EG].found || nearest_r4[GROUP_JET].found);
  assign fake_r4 = payload_r4.used && payload_r4.over_max && !linked_r4;

  always_ff @(posedge clk) begin
    if (core_link_valid_r4) begin
      linked_r5  <= linked_r4;
      fake_r5    <= fake_r4;
      empty_r5   <= !payload_r4.used || fake_r4;
      pile_up_r5 <= !payload_r4.pv;
      pt_r5      <= payload_r4.pt;
      eta_r5     <= payload_r4.eta;
      phi_r5     <= payload_r4.phi;
      charge_r5  <= payload_r4.charge;
    end
  end

  // cleared between tracks, because the pair units add their terms without an enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_pair_keep_r5 <= 1'b0;
    end else begin
      link_pair_keep_r5 <= core_link_valid_r4 && payload_r4.pv && !fake_r4;
    end
  end

  // e/gamma first, then jets; the object index is the group bit over the index in the group
  assign object_r5 = found_r5[GROUP_EG] ? {1'b1, index_r5[GROUP_EG]} : {1'b0, index_r5[GROUP_JET]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_core_fake_r6 <= 1'b0;
    end else begin
      link_core_fake_r6 <= core_link_valid_r5 && fake_r5;
    end
  end

  always_ff @(posedge clk) begin
    if (core_link_valid_r5) begin
      linked_r6  <= linked_r5;
      object_r6  <= object_r5;
      empty_r6   <= empty_r5;
      pile_up_r6 <= pile_up_r5;
      energy_r6  <= core_link_energy_r5[index_r5[GROUP_EG]];
      pt_r6      <= pt_r5;
      eta_r6     <= eta_r5;
      phi_r6     <= phi_r5;
      charge_r6  <= charge_r5;
    end
  end

  // electron test against the linked cluster
  assign limit_r6 = LIMIT_W'(energy_r6) + LIMIT_W'(energy_r6 >> core_link_ele_tol_shift_r6);
  assign electron_r6 = linked_r6 && object_r6[EG_BIT] && LIMIT_W'(pt_r6) <= limit_r6;

  always_comb begin
    if (pile_up_r6) begin
      kind_r6 = TYPE_CHARGED_PILE_UP;
    end else if (electron_r6) begin
      kind_r6 = TYPE_ELECTRON;
    end else begin
      kind_r6 = TYPE_CHARGED_HADRON;
    end
  end

  always_comb begin
    candidate_r6 = '0;
    if (!empty_r6) begin
      candidate_r6.charge = charge_r6;
      candidate_r6.kind = kind_r6;
      candidate_r6.phi = phi_r6;
      candidate_r6.eta = eta_r6;
      candidate_r6.pt = pt_r6 > CAND_PT_MAX ? CAND_PT_W'(CAND_PT_MAX) : pt_r6[CAND_PT_W-1:0];
    end
  end

  // charged candidate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_valid_r7 <= 1'b0;
    end else begin
      charged_valid_r7 <= core_link_valid_r6;
    end
  end

  always_ff @(posedge clk) begin
    if (core_link_valid_r6) begin
      charged_index_r7     <= core_link_index_r6;
      charged_candidate_r7 <= candidate_r6;
    end
  end

  assign link_core_charged_r7 = '{
          valid: charged_valid_r7,
          index: charged_index_r7,
          candidate: charged_candidate_r7
      };

  // linked pT, loaded by the first track of a pass
  always_ff @(posedge clk) begin
    if (core_link_valid_r6) begin
      for (int object = 0; object < NUM_OBJECTS; object++) begin
        link_core_linked_r7[object] <= (core_link_first_r6 ? '0 : link_core_linked_r7[object]) +
            (linked_r6 && object_r6 == OBJECT_INDEX_W'(object) ? LINKED_W'(pt_r6) : '0);
      end
    end
  end

endmodule
