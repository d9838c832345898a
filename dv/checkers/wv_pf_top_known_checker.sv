module wv_pf_top_known_checker (
    input logic clk,
    input logic rst_n,
    input logic tx_valid,
    input logic pready,
    input logic pslverr
);
  import wv_pf_dv_pkg::*;

  // the block is out of reset from the second rising edge after rst_n rises
  logic        [1:0] release_count;
  logic              reset_seen;
  logic              release_reported;
  int unsigned       known_checks;

  initial begin
    reset_seen = 1'b0;
    release_reported = 1'b0;
    known_checks = 0;
  end

  // a run that starts from known values would prove nothing here
  initial begin
    #0;
    check($isunknown({tx_valid, pready}),
          "outputs known before reset, so the run did not start from X");
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) release_count <= 2'd0;
    else if (release_count != 2'd2) release_count <= release_count + 2'd1;
  end

  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // control outputs known in reset and after it
  always @(posedge clk) begin
    if (reset_seen) begin
      known_checks++;
      check(!$isunknown({tx_valid, pready, pslverr}), $sformatf(
            "control output unknown: tx_valid %b, pready %b, pslverr %b", tx_valid, pready, pslverr
            ));
      if (rst_n && release_count == 2'd2 && !release_reported) begin
        release_reported = 1'b1;
        note($sformatf(
             "left reset with tx_valid %b, pready %b, pslverr %b", tx_valid, pready, pslverr));
      end
    end
  end

  // a run that never leaves reset has checked nothing
  final begin
    if (!release_reported) begin
      error_count++;
      $error("the block never left reset, so the control outputs were not checked");
    end
    $display("control outputs checked on %0d edges", known_checks);
  end

endmodule

bind wv_pf_top wv_pf_top_known_checker u_known_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .tx_valid(tx_valid),
    .pready  (pready),
    .pslverr (pslverr)
);
