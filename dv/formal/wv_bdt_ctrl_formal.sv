module wv_bdt_ctrl_formal (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic accepted,
    input logic ready,
    input logic commit_wait,
    input logic commit_wait_next,
    input logic error_next,
    input logic select_held
);

  logic setup_seen;
  logic waiting;

  always_ff @(posedge clk) begin
    setup_seen <= psel && !penable;
    waiting    <= psel && penable && !pready;
  end

  // Control holds the decode of the request that it accepted, unchanged while the request
  // waits. This closes the induction of the commit proofs.
  always_comb begin
    if (rst_n) begin
      if (accepted) begin
        assert (setup_seen || waiting);
        assert (ready == !commit_wait_next);
        assert (commit_wait == commit_wait_next);
        assert (pslverr == error_next);
        assert (select_held);
      end else begin
        assert (!ready && !commit_wait && !pslverr);
      end
    end
  end

endmodule

bind wv_bdt_ctrl wv_bdt_ctrl_formal u_ctrl_formal (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pready          (pready),
    .pslverr         (pslverr),
    .accepted        (apb_accepted_s1),
    .ready           (apb_ready_s1),
    .commit_wait     (apb_commit_wait_s1),
    .commit_wait_next(apb_commit_wait_s0),
    .error_next      (apb_error_s0),
    .select_held     (apb_write_select_s1 == ((pwrite && !apb_error_s0) ? apb_select_s0 : '0))
);
