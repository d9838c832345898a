module wv_pf_finalizer_checker
  import wv_pf_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          core_final_handoff_r22,
    input object_t    [   NUM_OBJECTS-1:0]               core_final_objects_r22,
    input logic       [   NUM_OBJECTS-1:0][LINKED_W-1:0] core_final_linked_r22,
    input logic       [   NUM_OBJECTS-1:0][ ALPHA_W-1:0] core_final_alpha_r22,
    input pass_cfg_t                                     core_final_cfg_r22,
    input logic                                          final_framer_valid,
    input logic       [OBJECT_INDEX_W-1:0]               final_framer_index,
    input candidate_t                                    final_framer_candidate
);

  // object i of a hand-off in p + 22 is on the outputs in p + 28 + i
  localparam int unsigned OUT_DELAY = 6;
  localparam int unsigned PASS_CYCLES = OUT_DELAY + NUM_OBJECTS;
  localparam longint CAND_PT_MAX = (64'd1 << CAND_PT_W) - 1;

  candidate_t [               1:0][NUM_OBJECTS-1:0] expected;
  logic                                             write_select;
  logic                                             read_select;
  logic       [   PASS_CYCLES-1:0]                  handoff_q;
  logic                                             output_expected;
  logic       [OBJECT_INDEX_W-1:0]                  index_expected;

  function automatic int unsigned float_code(input logic [ALPHA_W-1:0] alpha);
    int unsigned lead;
    if (alpha < 8) begin
      return int'(alpha);
    end
    lead = 0;
    for (int b = 0; b < ALPHA_W; b++) begin
      if (alpha[b]) begin
        lead = b;
      end
    end
    return 8 * (lead - 2) + ((alpha >> (lead - 3)) % 8);
  endfunction

  function automatic int abs_diff(input int a, input int b);
    return (a > b) ? a - b : b - a;
  endfunction

  // neutral candidates of a pass, straight from the interface specification
  function automatic candidate_t reference(
      input int object, input object_t [NUM_OBJECTS-1:0] objects,
      input logic [NUM_OBJECTS-1:0][LINKED_W-1:0] linked,
      input logic [NUM_OBJECTS-1:0][ALPHA_W-1:0] alpha, input pass_cfg_t cfg);
    longint residual;
    longint weight;
    longint weighted;
    longint code_delta;
    longint pt_min;
    longint alpha_zero;
    longint slope;
    logic photon;
    candidate_t candidate;

    photon   = object >= EG_FIRST;
    residual = longint'(objects[object].energy) - longint'(linked[object]);
    if (!photon) begin
      for (int m = EG_FIRST; m < NUM_OBJECTS; m++) begin
        if (objects[m].valid && (abs_diff(
                int'(objects[m].row), int'(objects[object].row)
            ) <= 2) && (abs_diff(
                int'(objects[m].col), int'(objects[object].col)
            ) <= 2)) begin
          residual -= (longint'(objects[m].energy) > longint'(linked[m])) ?
              longint'(objects[m].energy) : longint'(linked[m]);
        end
      end
    end
    if (residual < 0) begin
      residual = 0;
    end

    if (photon) begin
      alpha_zero = longint'(cfg.alpha_zero_photon);
      slope = longint'(cfg.slope_photon);
      pt_min = longint'(cfg.photon_pt_min);
    end else begin
      alpha_zero = longint'(cfg.alpha_zero_neutral);
      slope = longint'(cfg.slope_neutral);
      pt_min = longint'(cfg.neutral_pt_min);
    end
    weight = 256;
    if (cfg.puppi_en) begin
      code_delta = longint'(float_code(alpha[object])) - alpha_zero;
      if (code_delta < 0) begin
        code_delta = 0;
      end
      weight = (code_delta * slope) / 16;
      if (weight > 256) begin
        weight = 256;
      end
    end
    weighted  = (residual * weight) / 256;

    candidate = '0;
    if (objects[object].valid && (residual >= pt_min) && (weighted >= longint'(cfg.out_pt_min))) begin
      candidate.kind = photon ? TYPE_PHOTON : TYPE_NEUTRAL_HADRON;
      candidate.eta  = POS_W'(4 * objects[object].col + 2);
      candidate.phi  = POS_W'(4 * objects[object].row + 2);
      candidate.pt   = CAND_PT_W'((weighted > CAND_PT_MAX) ? CAND_PT_MAX : weighted);
    end
    return candidate;
  endfunction

  // expected candidates of the last two hand-offs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_select <= 1'b0;
      read_select  <= 1'b0;
      handoff_q    <= '0;
    end else begin
      handoff_q <= {handoff_q[PASS_CYCLES-2:0], core_final_handoff_r22};
      if (core_final_handoff_r22) begin
        write_select <= !write_select;
      end
      if (final_framer_valid && (final_framer_index == OBJECT_INDEX_W'(NUM_OBJECTS - 1))) begin
        read_select <= !read_select;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (core_final_handoff_r22) begin
      for (int object = 0; object < NUM_OBJECTS; object++) begin
        expected[write_select][object] <= reference(
            object,
            core_final_objects_r22,
            core_final_linked_r22,
            core_final_alpha_r22,
            core_final_cfg_r22
        );
      end
    end
  end

  always_comb begin
    output_expected = 1'b0;
    index_expected  = '0;
    for (int object = 0; object < NUM_OBJECTS; object++) begin
      if (handoff_q[OUT_DELAY-1+object]) begin
        output_expected = 1'b1;
        index_expected  = OBJECT_INDEX_W'(object);
      end
    end
  end

  // a reset low from time 0 has no falling edge, so the checks wait for one clock in reset
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_idle_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !final_framer_valid)
  else $error("finalizer output valid during reset");

  a_handoff_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_final_handoff_r22 |=> !core_final_handoff_r22 [* NUM_OBJECTS - 1])
  else $error("finalizer hand-offs closer than %0d cycles", NUM_OBJECTS);

  a_output_timing :
  assert property (@(posedge clk) disable iff (!rst_n) final_framer_valid == output_expected)
  else $error("finalizer output not %0d cycles after its hand-off", OUT_DELAY);

  a_output_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_framer_valid |-> final_framer_index == index_expected)
  else $error("finalizer object %0d out of order", $sampled(final_framer_index));

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) final_framer_valid |-> !$isunknown(
      {final_framer_index, final_framer_candidate}
  ))
  else $error("finalizer output unknown");

  a_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_framer_valid |-> final_framer_candidate ==
      expected[read_select][final_framer_index])
  else
    $error(
        "finalizer object %0d gives %h, expected %h",
        $sampled(
            final_framer_index
        ),
        $sampled(
            final_framer_candidate
        ),
        $sampled(
            expected[read_select][final_framer_index]
        )
    );

endmodule

bind wv_pf_finalizer wv_pf_finalizer_checker u_finalizer_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .core_final_handoff_r22(core_final_handoff_r22),
    .core_final_objects_r22(core_final_objects_r22),
    .core_final_linked_r22 (core_final_linked_r22),
    .core_final_alpha_r22  (core_final_alpha_r22),
    .core_final_cfg_r22    (core_final_cfg_r22),
    .final_framer_valid    (final_framer_valid),
    .final_framer_index    (final_framer_index),
    .final_framer_candidate(final_framer_candidate)
);
