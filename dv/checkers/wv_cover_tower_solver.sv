module wv_cover_tower_solver
  import wv_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input align_state_e               rx_solver_state,
    input logic                       coef_valid_s0,
    input logic         [  ROW_W-1:0] coef_row_s0,
    input logic                       coef_last_row_s0,
    input logic                       ctrl_solver_commit,
    input logic                       ctrl_solver_stage_write,
    input logic                       commit_copy,
    input logic         [EPOCH_W-1:0] epoch_q
);

  // commit in each row of a tick
  covergroup cg_solver_commit_row with function sample (int unsigned row);
    cp_row: coverpoint row {bins at[] = {[0 : NUM_ROWS - 1]};}
  endgroup

  cg_solver_commit_row commit_row_cover = new();

  always @(posedge clk) begin
    if (rst_n && ctrl_solver_commit && coef_valid_s0 && rx_solver_state == ALIGN_RUN) begin
      commit_row_cover.sample(int'(coef_row_s0));
    end
  end

  c_commit_between_rows :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_solver_commit && !coef_valid_s0 && rx_solver_state == ALIGN_RUN);

  c_commit_out_of_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_solver_commit && rx_solver_state != ALIGN_RUN);

  // copy and staging while pending
  c_copy_at_last_row :
  cover property (@(posedge clk) disable iff (!rst_n) commit_copy && coef_last_row_s0);

  c_copy_out_of_run :
  cover property (@(posedge clk) disable iff (!rst_n) commit_copy && rx_solver_state != ALIGN_RUN);

  c_stage_write_in_copy_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_solver_stage_write && commit_copy);

  c_commit_in_copy_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_solver_commit && commit_copy);

  c_epoch_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) commit_copy && &epoch_q);

endmodule

bind wv_tower_solver wv_cover_tower_solver u_cover (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .rx_solver_state        (rx_solver_state),
    .coef_valid_s0          (coef_valid_s0),
    .coef_row_s0            (coef_row_s0),
    .coef_last_row_s0       (coef_last_row_s0),
    .ctrl_solver_commit     (ctrl_solver_commit),
    .ctrl_solver_stage_write(ctrl_solver_stage_write),
    .commit_copy            (commit_copy),
    .epoch_q                (epoch_q)
);
