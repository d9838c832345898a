module wv_bdt_commits_formal
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_bdt_pkg::*;
#(
    parameter int unsigned COPY_LINE_LENGTH = 1
) (
    input  logic                          clk,
    input  logic                          rst_sync_n,
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic   [      APB_ADDR_W-1:0] paddr,
    input  logic   [      APB_DATA_W-1:0] pwdata,
    input  logic                          pready,
    input  logic                          pslverr,
    input  logic                          slot_first,
    input  epoch_t                        store_epoch,
    input  logic                          store_configured,
    input  logic                          store_busy,
    input  logic                          commit_pending,
    input  logic   [COPY_LINE_LENGTH-1:0] copy_line,
    output logic                          commit_access,
    output epoch_t                        commits,
    output logic                          configured,
    output epoch_t                        frame_epoch,
    output logic                          frame_configured
);

  logic                    started = 1'b0;
  logic                    setup_seen;
  logic                    waiting;
  logic   [APB_ADDR_W-1:0] held_addr;
  logic   [APB_DATA_W-1:0] held_data;
  logic                    held_write;

  epoch_t                  commits_now;
  logic                    configured_now;
  epoch_t                  epoch_of_frame;
  logic                    configured_frame;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // apb requester rules
  always_ff @(posedge clk) begin
    setup_seen <= started && psel && !penable;
    waiting    <= started && psel && penable && !pready;
    held_addr  <= paddr;
    held_data  <= pwdata;
    held_write <= pwrite;
  end

  always_comb begin
    if (started) begin
      assume (!penable || psel);
      if (setup_seen || waiting) begin
        assume (psel && penable);
        assume ((paddr == held_addr) && (pwdata == held_data) && (pwrite == held_write));
      end else begin
        assume (!penable);
      end
    end
  end

  // commits as the specification counts them, from the access cycle of the write
  assign commit_access = rst_sync_n && psel && penable && pready && pwrite && !pslverr &&
      (paddr == ADDR_CTRL) && pwdata[CTRL_COMMIT_BIT];
  assign commits_now = commits + epoch_t'(commit_access);
  assign configured_now = configured || commit_access;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      commits    <= '0;
      configured <= 1'b0;
    end else begin
      commits    <= commits_now;
      configured <= configured_now;
    end
  end

  // a commit written in the first slot of a frame applies to it
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      epoch_of_frame   <= '0;
      configured_frame <= 1'b0;
    end else if (slot_first) begin
      epoch_of_frame   <= commits_now;
      configured_frame <= configured_now;
    end
  end

  assign frame_epoch = slot_first ? commits_now : epoch_of_frame;
  assign frame_configured = slot_first ? configured_now : configured_frame;

  // The store's epoch trails the count by the commit not yet taken, and the store is busy
  // exactly while a commit waits or its copy token runs. These close the induction.
  always_comb begin
    if (rst_sync_n) begin
      assert (commits == store_epoch + epoch_t'(commit_pending));
      assert (configured == (store_configured || commit_pending));
      assert (configured || (commits == '0));
      assert (store_busy == (commit_pending || (copy_line != '0)));
      assert ((copy_line == '0) || (store_busy && !commit_pending));
      assert ((copy_line & (copy_line - 1'b1)) == '0);
    end
  end

endmodule
