module wv_cover_bdt_model_store
  import wv_bdt_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   in_frame_x1,
    input logic   first_x1,
    input logic   back_dated_x1,
    input logic   ctrl_store_write,
    input logic   ctrl_store_commit,
    input logic   commit_with_frame,
    input logic   commit_at_once,
    input logic   commit_take,
    input logic   copy_active,
    input logic   copy_end,
    input epoch_t store_epoch
);

  logic commit_q;
  logic copy_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q   <= 1'b0;
      copy_end_q <= 1'b0;
    end else begin
      commit_q   <= ctrl_store_commit;
      copy_end_q <= copy_end;
    end
  end

  // commit taken with a frame, also one whose first slot is the commit's access cycle
  c_commit_with_frame :
  cover property (@(posedge clk) disable iff (!rst_n) commit_with_frame);

  c_commit_with_frame_at_access :
  cover property (@(posedge clk) disable iff (!rst_n) commit_with_frame && commit_q);

  c_commit_with_back_dated_frame :
  cover property (@(posedge clk) disable iff (!rst_n) commit_with_frame && back_dated_x1);

  // commit taken at once, in the cycle after its write and after frames kept it waiting
  c_commit_at_once :
  cover property (@(posedge clk) disable iff (!rst_n) commit_at_once);

  c_commit_at_once_next_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) commit_at_once && commit_q);

  c_commit_at_once_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n) commit_at_once && !commit_q);

  c_epoch_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) commit_take && &store_epoch);

  // the next frame starts while the copy runs down the levels
  c_frame_during_copy :
  cover property (@(posedge clk) disable iff (!rst_n) copy_active && in_frame_x1 && first_x1);

  // held transfers land in the cycle after the copy
  c_second_commit_after_copy :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_store_commit && copy_end_q);

  c_staging_write_after_copy :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_store_write && copy_end_q);

endmodule

bind wv_bdt_model_store wv_cover_bdt_model_store u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_frame_x1      (rx_slot_x1.in_frame),
    .first_x1         (rx_slot_x1.first),
    .back_dated_x1    (rx_slot_x1.position != '0),
    .ctrl_store_write (ctrl_store_write),
    .ctrl_store_commit(ctrl_store_commit),
    .commit_with_frame(commit_with_frame),
    .commit_at_once   (commit_at_once),
    .commit_take      (commit_take),
    .copy_active      (|copy_line),
    .copy_end         (copy_end),
    .store_epoch      (store_epoch)
);
