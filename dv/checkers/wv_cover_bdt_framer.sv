module wv_cover_bdt_framer
  import wv_bdt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  active_x17,
    input logic [POSITION_W-1:0] position_x17,
    input logic [POSITION_W-1:0] missing_x17,
    input logic                  error_x17,
    input logic                  configured_x17,
    input logic                  framer_ctrl_frame_out,
    input logic                  framer_ctrl_passes_valid,
    input logic [PASS_INC_W-1:0] framer_ctrl_jet_passes,
    input logic [PASS_INC_W-1:0] framer_ctrl_eg_passes
);

  localparam logic [POSITION_W-1:0] LAST_POSITION = '1;
  localparam logic [PASS_INC_W-1:0] CLASS_ALL = PASS_INC_W'(JETS_PER_FRAME);

  logic last_word;
  logic passes_valid_q;

  assign last_word = active_x17 && position_x17 == LAST_POSITION;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_valid_q <= 1'b0;
    end else begin
      passes_valid_q <= framer_ctrl_passes_valid;
    end
  end

  // frames in the crc stage, decided at their last word
  c_scored_frame :
  cover property (@(posedge clk) disable iff (!rst_n) last_word && configured_x17 && !error_x17);

  c_error_frame :
  cover property (@(posedge clk) disable iff (!rst_n) last_word && configured_x17 && error_x17);

  c_unconfigured_frame :
  cover property (@(posedge clk) disable iff (!rst_n) last_word && !configured_x17);

  c_back_dated_frame :
  cover property (@(posedge clk) disable iff (!rst_n) last_word && missing_x17 != '0);

  c_last_word_only_frame :
  cover property (@(posedge clk) disable iff (!rst_n) last_word && missing_x17 == LAST_POSITION);

  // output lane
  c_frames_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) framer_ctrl_frame_out && passes_valid_q);

  c_every_result_passes :
  cover property (@(posedge clk) disable iff (!rst_n)
      framer_ctrl_passes_valid && framer_ctrl_jet_passes == CLASS_ALL &&
      framer_ctrl_eg_passes == CLASS_ALL);

endmodule

bind wv_bdt_framer wv_cover_bdt_framer u_cover (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .active_x17              (active_x17),
    .position_x17            (position_x17),
    .missing_x17             (missing_x17),
    .error_x17               (error_x17),
    .configured_x17          (configured_x17),
    .framer_ctrl_frame_out   (framer_ctrl_frame_out),
    .framer_ctrl_passes_valid(framer_ctrl_passes_valid),
    .framer_ctrl_jet_passes  (framer_ctrl_jet_passes),
    .framer_ctrl_eg_passes   (framer_ctrl_eg_passes)
);
