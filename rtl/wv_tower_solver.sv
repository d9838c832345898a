module wv_tower_solver
  import wv_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  raw_row_t                         rx_solver_row,
    input  logic                             rx_solver_rec_valid,
    input  tick_rec_t                        rx_solver_rec,
    input  align_state_e                     rx_solver_state,
    input  logic                             ctrl_solver_stage_write,
    input  logic         [TOWER_INDEX_W-1:0] ctrl_solver_stage_tower,
    input  stage_word_e                      ctrl_solver_stage_word,
    input  logic         [   APB_DATA_W-1:0] ctrl_solver_stage_wdata,
    input  logic         [TOWER_INDEX_W-1:0] ctrl_solver_stage_read_tower,
    input  stage_word_e                      ctrl_solver_stage_read_word,
    input  logic                             ctrl_solver_commit,
    output logic         [   APB_DATA_W-1:0] solver_ctrl_stage_rdata,
    output logic                             solver_ctrl_pending,
    output logic                             solver_ctrl_copy,
    output logic         [      EPOCH_W-1:0] solver_ctrl_epoch,
    output logic                             solver_ctrl_configured,
    output tower_row_t                       hold_engine_row,
    output tick_rec_t                        hold_engine_rec
);

  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(NUM_ROWS - 1);
  localparam int unsigned DATAPATH_DEPTH = 4;

  // row 0 leaves together with the verdict, which comes with row 15
  localparam int unsigned HOLD_DEPTH = NUM_ROWS - 1 - DATAPATH_DEPTH;

  logic                                     coef_valid_s0;
  logic      [   ROW_W-1:0]                 coef_row_s0;
  logic                                     coef_last_row_s0;

  logic                                     pending_q;
  logic                                     commit_copy;
  logic      [ EPOCH_W-1:0]                 epoch_q;
  logic                                     configured_q;
  logic      [ EPOCH_W-1:0]                 tick_epoch_q;
  logic                                     tick_configured_q;

  logic      [NUM_COLS-1:0]                 ctrl_bank_write;
  logic      [   COL_W-1:0]                 stage_write_col;
  logic      [   ROW_W-1:0]                 stage_write_row;
  logic      [   COL_W-1:0]                 stage_read_col;
  logic      [   ROW_W-1:0]                 stage_read_row;
  logic      [NUM_COLS-1:0][APB_DATA_W-1:0] bank_ctrl_rdata;
  coef_t     [NUM_COLS-1:0]                 bank_column_coef_s0;

  logic                                     valid_s1;
  logic                                     valid_s2;
  logic                                     valid_s3;
  logic                                     valid_s4;
  logic                                     configured_s1;
  logic                                     configured_s2;
  logic                                     configured_s3;
  logic                                     configured_s4;
  logic      [   ROW_W-1:0]                 row_s1;
  logic      [   ROW_W-1:0]                 row_s2;
  logic      [   ROW_W-1:0]                 row_s3;
  logic      [   ROW_W-1:0]                 row_s4;
  tower_t    [NUM_COLS-1:0]                 column_hold_towers_s4;

  tick_rec_t                                solver_hold_rec;

  // coefficient stage
  assign coef_valid_s0 = rx_solver_row.valid;
  assign coef_row_s0 = rx_solver_row.row;
  assign coef_last_row_s0 = coef_valid_s0 && (coef_row_s0 == LAST_ROW);

  // In run the copy waits for row 15. Out of run it is made at once, but a row still at the
  // coefficient stage holds it back, so a tick never mixes two sets.
  assign commit_copy = pending_q && (coef_last_row_s0
      || (rx_solver_state != ALIGN_RUN && !coef_valid_s0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (ctrl_solver_commit || commit_copy) begin
      pending_q <= ctrl_solver_commit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q      <= '0;
      configured_q <= 1'b0;
    end else if (commit_copy) begin
      epoch_q      <= epoch_q + 1'b1;
      configured_q <= 1'b1;
    end
  end

  // set of the tick, taken with row 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_epoch_q      <= '0;
      tick_configured_q <= 1'b0;
    end else if (coef_valid_s0 && (coef_row_s0 == '0)) begin
      tick_epoch_q      <= epoch_q;
      tick_configured_q <= configured_q;
    end
  end

  assign solver_ctrl_pending = pending_q;
  assign solver_ctrl_copy = commit_copy;
  assign solver_ctrl_epoch = epoch_q;
  assign solver_ctrl_configured = configured_q;

  // staging access
  assign {stage_write_col, stage_write_row} = ctrl_solver_stage_tower;
  assign {stage_read_col, stage_read_row} = ctrl_solver_stage_read_tower;

  always_comb begin
    ctrl_bank_write = '0;
    ctrl_bank_write[stage_write_col] = ctrl_solver_stage_write;
  end

  assign solver_ctrl_stage_rdata = bank_ctrl_rdata[stage_read_col];

  // column banks and datapaths
  for (genvar col = 0; col < NUM_COLS; col++) begin : g_column
    wv_coef_bank u_coef_bank (
        .clk                 (clk),
        .ctrl_bank_write     (ctrl_bank_write[col]),
        .ctrl_bank_write_row (stage_write_row),
        .ctrl_bank_write_word(ctrl_solver_stage_word),
        .ctrl_bank_wdata     (ctrl_solver_stage_wdata),
        .ctrl_bank_read_row  (stage_read_row),
        .ctrl_bank_read_word (ctrl_solver_stage_read_word),
        .bank_ctrl_rdata     (bank_ctrl_rdata[col]),
        .commit_bank_copy    (commit_copy),
        .rx_bank_row_s0      (coef_row_s0),
        .bank_column_coef_s0 (bank_column_coef_s0[col])
    );

    wv_solver_column u_solver_column (
        .clk                 (clk),
        .pipe_column_load_s0 (coef_valid_s0),
        .pipe_column_load_s1 (valid_s1),
        .pipe_column_load_s2 (valid_s2),
        .pipe_column_load_s3 (valid_s3),
        .rx_column_raw_s0    (rx_solver_row.towers[col]),
        .bank_column_coef_s0 (bank_column_coef_s0[col]),
        .column_hold_tower_s4(column_hold_towers_s4[col])
    );
  end

  // row control through the datapath
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      row_s1   <= '0;
      row_s2   <= '0;
      row_s3   <= '0;
      row_s4   <= '0;
    end else begin
      valid_s1 <= coef_valid_s0;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      row_s1   <= coef_row_s0;
      row_s2   <= row_s1;
      row_s3   <= row_s2;
      row_s4   <= row_s3;
    end
  end

  // an unconfigured tick enters the hold as zero towers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      configured_s1 <= 1'b0;
      configured_s2 <= 1'b0;
      configured_s3 <= 1'b0;
      configured_s4 <= 1'b0;
    end else begin
      configured_s1 <= configured_q;
      configured_s2 <= configured_s1;
      configured_s3 <= configured_s2;
      configured_s4 <= configured_s3;
    end
  end

  // complete tick record
  always_comb begin
    solver_hold_rec            = rx_solver_rec;
    solver_hold_rec.epoch      = tick_epoch_q;
    solver_hold_rec.configured = tick_configured_q;
  end

  wv_verdict_hold #(
      .DEPTH(HOLD_DEPTH)
  ) u_verdict_hold (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .column_hold_valid_s4     (valid_s4),
      .column_hold_configured_s4(configured_s4),
      .column_hold_row_s4       (row_s4),
      .column_hold_towers_s4    (column_hold_towers_s4),
      .rx_hold_rec_valid        (rx_solver_rec_valid),
      .solver_hold_rec          (solver_hold_rec),
      .hold_engine_row          (hold_engine_row),
      .hold_engine_rec          (hold_engine_rec)
  );

endmodule
