module wv_bdt_score
  import wv_bdt_pkg::*;
#(
    parameter  int unsigned NUM_TREES  = 16,
    parameter  int unsigned TREE_DEPTH = 4,
    localparam int unsigned NUM_LEAVES = 1 << TREE_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input tag_t engine_score_tag_lf,
    input logic [NUM_TREES-1:0][TREE_DEPTH-1:0] engine_score_path_lf,
    input logic [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] store_score_leaves,
    input logic [NUM_CLASSES-1:0][BIAS_W-1:0] store_score_bias,
    input score_cfg_t ctrl_score_cfg,
    output tag_t score_framer_tag_res,
    output result_t score_framer_result_res
);

  // leaves, bias and the correction row
  localparam int unsigned NUM_OPERANDS = NUM_TREES + 2;
  localparam int unsigned BIAS_OPERAND = NUM_TREES;
  localparam int unsigned CORRECTION_OPERAND = NUM_TREES + 1;

  // Every leaf and the bias enter the sum with the sign bit inverted, which adds
  // 2^(w-1) to each. The correction row takes the total back off, so no operand needs
  // sign extension.
  localparam logic [SCORE_W-1:0] SIGN_CORRECTION = SCORE_W'((1 << SCORE_W) -
      NUM_TREES * (1 << (LEAF_W - 1)) - (1 << (BIAS_W - 1)));

  localparam int unsigned SATURATION_W = SCORE_W - OUT_SCORE_W + 1;

  // rows left after layers of 3:2 compressors
  function automatic int unsigned rows_after(input int unsigned layers);
    int unsigned rows;
    rows = NUM_OPERANDS;
    for (int unsigned layer = 0; layer < layers; layer++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int unsigned layers_needed();
    int unsigned rows;
    int unsigned layers;
    rows   = NUM_OPERANDS;
    layers = 0;
    while (rows > 2) begin
      rows = 2 * (rows / 3) + rows % 3;
      layers++;
    end
    return layers;
  endfunction

  localparam int unsigned NUM_LAYERS = layers_needed();

  logic                                        in_frame_cs;
  logic                                        first_cs;
  logic                                        valid_cs;
  logic                                        eg_cs;
  logic        [  POSITION_W-1:0]              position_cs;

  logic                                        in_frame_add;
  logic                                        first_add;
  logic                                        valid_add;
  logic                                        eg_add;
  logic        [  POSITION_W-1:0]              position_add;

  logic                                        in_frame_res;
  logic                                        first_res;
  logic                                        valid_res;
  logic                                        eg_res;
  logic        [  POSITION_W-1:0]              position_res;

  logic        [   NUM_TREES-1:0][ LEAF_W-1:0] leaves_lf;
  logic        [   NUM_TREES-1:0][ LEAF_W-1:0] leaves_cs;
  logic        [      BIAS_W-1:0]              bias_cs;
  logic        [NUM_OPERANDS-1:0][SCORE_W-1:0] operands_cs;
  logic        [     SCORE_W-1:0]              sum_cs;
  logic        [     SCORE_W-1:1]              carry_cs;

  logic        [     SCORE_W-1:0]              sum_add;
  logic        [     SCORE_W-1:1]              carry_add;
  score_cfg_t                                  cfg_shadow;
  logic signed [     SCORE_W-1:0]              score_add;
  logic signed [     SCORE_W-1:0]              pass_thr_add;
  logic        [     SHIFT_W-1:0]              shift_add;
  logic signed [     SCORE_W-1:0]              shifted_add;
  logic                                        fits_add;
  result_t                                     result_add;

  result_t                                     result_res;

  // tag control, reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_cs  <= 1'b0;
      first_cs     <= 1'b0;
      valid_cs     <= 1'b0;
      in_frame_add <= 1'b0;
      first_add    <= 1'b0;
      valid_add    <= 1'b0;
      in_frame_res <= 1'b0;
      first_res    <= 1'b0;
      valid_res    <= 1'b0;
    end else begin
      in_frame_cs  <= engine_score_tag_lf.in_frame;
      first_cs     <= engine_score_tag_lf.first;
      valid_cs     <= engine_score_tag_lf.valid;
      in_frame_add <= in_frame_cs;
      first_add    <= first_cs;
      valid_add    <= valid_cs;
      in_frame_res <= in_frame_add;
      first_res    <= first_add;
      valid_res    <= valid_add;
    end
  end

  // tag data
  always_ff @(posedge clk) begin
    eg_cs        <= engine_score_tag_lf.eg;
    position_cs  <= engine_score_tag_lf.position;
    eg_add       <= eg_cs;
    position_add <= position_cs;
    eg_res       <= eg_add;
    position_res <= position_add;
  end

  // leaf select
  always_comb begin
    for (int tree = 0; tree < NUM_TREES; tree++) begin
      leaves_lf[tree] = store_score_leaves[engine_score_tag_lf.eg][tree][engine_score_path_lf[tree]];
    end
  end

  always_ff @(posedge clk) begin
    if (engine_score_tag_lf.valid) begin
      leaves_cs <= leaves_lf;
    end
  end

  // carry-save sum of leaves and bias
  assign bias_cs = store_score_bias[eg_cs];

  always_comb begin
    for (int tree = 0; tree < NUM_TREES; tree++) begin
      operands_cs[tree] = SCORE_W'({!leaves_cs[tree][LEAF_W-1], leaves_cs[tree][LEAF_W-2:0]});
    end
    operands_cs[BIAS_OPERAND]       = SCORE_W'({!bias_cs[BIAS_W-1], bias_cs[BIAS_W-2:0]});
    operands_cs[CORRECTION_OPERAND] = SIGN_CORRECTION;
  end

  for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_layer
    localparam int unsigned ROWS_IN = rows_after(layer);
    localparam int unsigned ROWS_OUT = rows_after(layer + 1);
    localparam int unsigned GROUPS = ROWS_IN / 3;

    logic [ ROWS_IN-1:0][SCORE_W-1:0] rows_in;
    logic [ROWS_OUT-1:0][SCORE_W-1:0] rows_out;

    if (layer == 0) begin : g_first
      assign rows_in = operands_cs;
    end else begin : g_next
      assign rows_in = g_layer[layer-1].rows_out;
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      logic [SCORE_W-1:0] a;
      logic [SCORE_W-1:0] b;
      logic [SCORE_W-1:0] c;
      logic [SCORE_W-2:0] majority;

      assign a = rows_in[3*group];
      assign b = rows_in[3*group+1];
      assign c = rows_in[3*group+2];
      assign majority = (SCORE_W - 1)'((a & b) | (a & c) | (b & c));
      assign rows_out[2*group] = a ^ b ^ c;
      assign rows_out[2*group+1] = {majority, 1'b0};
    end

    for (genvar row = 3 * GROUPS; row < ROWS_IN; row++) begin : g_pass
      assign rows_out[row-GROUPS] = rows_in[row];
    end
  end

  assign sum_cs   = g_layer[NUM_LAYERS-1].rows_out[0];
  assign carry_cs = g_layer[NUM_LAYERS-1].rows_out[1][SCORE_W-1:1];

  always_ff @(posedge clk) begin
    if (valid_cs) begin
      sum_add   <= sum_cs;
      carry_add <= carry_cs;
    end
  end

  // thresholds and shifts switch whole at the first tag of a frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_shadow <= '0;
    end else if (in_frame_cs && first_cs) begin
      cfg_shadow <= ctrl_score_cfg;
    end
  end

  // final add, pass, shift and saturation
  assign score_add = sum_add + {carry_add, 1'b0};
  assign pass_thr_add = cfg_shadow.pass_thr[eg_add];
  assign shift_add = cfg_shadow.shift[eg_add];
  assign shifted_add = score_add >>> shift_add;
  assign fits_add = shifted_add[SCORE_W-1-:SATURATION_W] == {SATURATION_W{shifted_add[SCORE_W-1]}};

  always_comb begin
    result_add.pass = score_add >= pass_thr_add;
    if (fits_add) begin
      result_add.score = shifted_add[OUT_SCORE_W-1:0];
    end else begin
      result_add.score = {shifted_add[SCORE_W-1], {(OUT_SCORE_W - 1) {!shifted_add[SCORE_W-1]}}};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_add) begin
      result_res <= result_add;
    end
  end

  always_comb begin
    score_framer_tag_res.in_frame = in_frame_res;
    score_framer_tag_res.first    = first_res;
    score_framer_tag_res.valid    = valid_res;
    score_framer_tag_res.eg       = eg_res;
    score_framer_tag_res.position = position_res;
  end

  // zero for an invalid tag, also after a reset that saw no clock edge
  assign score_framer_result_res = valid_res ? result_res : '0;

endmodule
