module wv_bdt_score_checker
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
    input score_cfg_t cfg_shadow,
    input tag_t score_framer_tag_res,
    input result_t score_framer_result_res
);

  localparam int unsigned DELAY = 3;
  localparam int OUT_SCORE_MAX = (1 << (OUT_SCORE_W - 1)) - 1;
  localparam int OUT_SCORE_MIN = -(1 << (OUT_SCORE_W - 1));

  logic       [DELAY:1] in_frame_q;
  logic       [DELAY:1] first_q;
  logic       [DELAY:1] valid_q;
  tag_t       [DELAY:1] tag_q;

  score_cfg_t           cfg_model;
  logic                 first_cs;

  int                   leaf_total_lf;
  int                   leaf_total_cs;
  int                   score_cs;
  int                   score_add;
  result_t              expected_add;
  result_t              expected_res;

  function automatic result_t reference(input int score, input logic [SCORE_W-1:0] pass_thr,
                                        input logic [SHIFT_W-1:0] shift);
    int shifted;
    result_t result;
    shifted = score >>> shift;
    if (shifted > OUT_SCORE_MAX) begin
      shifted = OUT_SCORE_MAX;
    end else if (shifted < OUT_SCORE_MIN) begin
      shifted = OUT_SCORE_MIN;
    end
    result.pass  = score >= int'($signed(pass_thr));
    result.score = OUT_SCORE_W'(shifted);
    return result;
  endfunction

  // control bits expected at the result stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= '0;
      first_q    <= '0;
      valid_q    <= '0;
    end else begin
      in_frame_q <= {in_frame_q[DELAY-1:1], engine_score_tag_lf.in_frame};
      first_q    <= {first_q[DELAY-1:1], engine_score_tag_lf.first};
      valid_q    <= {valid_q[DELAY-1:1], engine_score_tag_lf.valid};
    end
  end

  assign first_cs = in_frame_q[1] && first_q[1];

  // reference score, leaves read at the leaf stage and the bias one stage later
  always_comb begin
    leaf_total_lf = 0;
    for (int tree = 0; tree < NUM_TREES; tree++) begin
      leaf_total_lf += int
          '($signed(store_score_leaves[engine_score_tag_lf.eg][tree][engine_score_path_lf[tree]]));
    end
  end

  assign score_cs = leaf_total_cs + int'($signed(store_score_bias[tag_q[1].eg]));
  assign expected_add = reference(
      score_add, cfg_model.pass_thr[tag_q[2].eg], cfg_model.shift[tag_q[2].eg]
  );

  always_ff @(posedge clk) begin
    tag_q         <= {tag_q[DELAY-1:1], engine_score_tag_lf};
    leaf_total_cs <= leaf_total_lf;
    score_add     <= score_cs;
    expected_res  <= expected_add;
  end

  // threshold and shift copy that a frame is scored with
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_model <= '0;
    end else if (first_cs) begin
      cfg_model <= ctrl_score_cfg;
    end
  end

  // tag delay
  a_tag_control_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      {score_framer_tag_res.in_frame, score_framer_tag_res.first, score_framer_tag_res.valid} ==
      {in_frame_q[DELAY], first_q[DELAY], valid_q[DELAY]})
  else $error("score tag control bits not delayed by exactly %0d cycles", DELAY);

  a_tag_data_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_framer_tag_res.in_frame |-> score_framer_tag_res.eg == tag_q[DELAY].eg &&
      score_framer_tag_res.position == tag_q[DELAY].position)
  else $error("score tag class or position not delayed by exactly %0d cycles", DELAY);

  a_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {score_framer_tag_res.in_frame, score_framer_tag_res.first, score_framer_tag_res.valid}
  ))
  else $error("score tag control bits unknown");

  // result
  a_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !score_framer_tag_res.valid |-> score_framer_result_res == '0)
  else $error("score result not zero for an invalid candidate");

  a_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_framer_tag_res.valid |-> score_framer_result_res == expected_res)
  else $error("score result %0h, expected %0h", score_framer_result_res, expected_res);

  // threshold and shift copy
  a_shadow_only_at_first :
  assert property (@(posedge clk) disable iff (!rst_n) !first_cs |=> $stable(cfg_shadow))
  else $error("score threshold copy changed without a first tag");

  a_shadow_loads :
  assert property (@(posedge clk) disable iff (!rst_n) first_cs |=> cfg_shadow == $past(
      ctrl_score_cfg
  ))
  else $error("score threshold copy not loaded at a first tag");

  a_shadow_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cfg_shadow))
  else $error("score threshold copy unknown");

endmodule

bind wv_bdt_score wv_bdt_score_checker #(
    .NUM_TREES (NUM_TREES),
    .TREE_DEPTH(TREE_DEPTH)
) u_score_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .engine_score_tag_lf    (engine_score_tag_lf),
    .engine_score_path_lf   (engine_score_path_lf),
    .store_score_leaves     (store_score_leaves),
    .store_score_bias       (store_score_bias),
    .ctrl_score_cfg         (ctrl_score_cfg),
    .cfg_shadow             (cfg_shadow),
    .score_framer_tag_res   (score_framer_tag_res),
    .score_framer_result_res(score_framer_result_res)
);
