module wv_pf_assoc
  import wv_pf_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  pass_track_t                     front_core_track_r1,
    input  vertex_t                         front_core_vertex,
    input  logic        [    QUALITY_W-1:0] core_assoc_quality_min,
    input  logic        [         DZ_W-1:0] core_assoc_dz_max,
    input  logic        [         PT_W-1:0] core_assoc_track_pt_max,
    output logic                            assoc_core_valid_r2,
    output logic                            assoc_core_first_r2,
    output logic        [TRACK_INDEX_W-1:0] assoc_core_index_r2,
    output logic                            assoc_core_used_r2,
    output logic                            assoc_core_pv_r2,
    output logic                            assoc_core_over_max_r2,
    output logic        [         PT_W-1:0] assoc_core_pt_r2,
    output logic        [        PT2_W-1:0] assoc_core_pt2_r2,
    output logic        [        POS_W-1:0] assoc_core_eta_r2,
    output logic        [        POS_W-1:0] assoc_core_phi_r2,
    output logic                            assoc_core_charge_r2
);

  localparam logic [PT_W-1:0] PT_SAT_MAX = PT_W'((1 << PT_SAT_W) - 1);

  track_t                     track_r1;
  logic                       used_r1;
  logic signed [       Z_W:0] dz_r1;
  logic        [       Z_W:0] dz_abs_r1;
  logic                       near_r1;
  logic                       pv_r1;
  logic        [PT_SAT_W-1:0] pt_sat_r1;
  logic        [   PT2_W-1:0] pt2_r1;

  assign track_r1 = front_core_track_r1.track;

  // used and primary vertex
  assign used_r1 = track_r1.valid && track_r1.quality >= core_assoc_quality_min;

  assign dz_r1 = $signed(
      {track_r1.z0[Z_W-1], track_r1.z0}
  ) - $signed(
      {front_core_vertex.z[Z_W-1], front_core_vertex.z}
  );
  assign dz_abs_r1 = dz_r1[Z_W] ? unsigned'(-dz_r1) : unsigned'(dz_r1);
  assign near_r1 = dz_abs_r1 <= (Z_W + 1)'(core_assoc_dz_max);
  assign pv_r1 = used_r1 && (!front_core_vertex.valid || near_r1);

  // saturated square for the PUPPI sum
  assign pt_sat_r1 = track_r1.pt > PT_SAT_MAX ? PT_SAT_W'(PT_SAT_MAX) : track_r1.pt[PT_SAT_W-1:0];
  assign pt2_r1 = PT2_W'(pt_sat_r1) * PT2_W'(pt_sat_r1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assoc_core_valid_r2 <= 1'b0;
      assoc_core_first_r2 <= 1'b0;
    end else begin
      assoc_core_valid_r2 <= front_core_track_r1.valid;
      assoc_core_first_r2 <= front_core_track_r1.valid && front_core_track_r1.first;
    end
  end

  always_ff @(posedge clk) begin
    if (front_core_track_r1.valid) begin
      assoc_core_index_r2    <= front_core_track_r1.index;
      assoc_core_used_r2     <= used_r1;
      assoc_core_pv_r2       <= pv_r1;
      assoc_core_over_max_r2 <= track_r1.pt > core_assoc_track_pt_max;
      assoc_core_pt_r2       <= track_r1.pt;
      assoc_core_pt2_r2      <= pt2_r1;
      assoc_core_eta_r2      <= track_r1.eta;
      assoc_core_phi_r2      <= track_r1.phi;
      assoc_core_charge_r2   <= track_r1.charge;
    end
  end

endmodule
