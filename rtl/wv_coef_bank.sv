module wv_coef_bank
  import wv_pkg::*;
(
    input  logic                         clk,
    input  logic                         ctrl_bank_write,
    input  logic        [     ROW_W-1:0] ctrl_bank_write_row,
    input  stage_word_e                  ctrl_bank_write_word,
    input  logic        [APB_DATA_W-1:0] ctrl_bank_wdata,
    input  logic        [     ROW_W-1:0] ctrl_bank_read_row,
    input  stage_word_e                  ctrl_bank_read_word,
    output logic        [APB_DATA_W-1:0] bank_ctrl_rdata,
    input  logic                         commit_bank_copy,
    input  logic        [     ROW_W-1:0] rx_bank_row_s0,
    output coef_t                        bank_column_coef_s0
);

  coef_t [NUM_ROWS-1:0] staging_q;
  coef_t [NUM_ROWS-1:0] active_q;

  logic  [NUM_ROWS-1:0] write_a;
  logic  [NUM_ROWS-1:0] write_b;
  logic  [NUM_ROWS-1:0] write_ped;
  coef_t                read_coef;

  // staging write decode
  always_comb begin
    write_a   = '0;
    write_b   = '0;
    write_ped = '0;
    if (ctrl_bank_write) begin
      unique case (ctrl_bank_write_word)
        STAGE_WORD_A:   write_a[ctrl_bank_write_row] = 1'b1;
        STAGE_WORD_B:   write_b[ctrl_bank_write_row] = 1'b1;
        STAGE_WORD_PED: write_ped[ctrl_bank_write_row] = 1'b1;
        default:        ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (write_a[row]) begin
        staging_q[row].a_s <= ctrl_bank_wdata[COEF_W-1:0];
        staging_q[row].a_c <= ctrl_bank_wdata[16+:COEF_W];
      end
      if (write_b[row]) begin
        staging_q[row].b_s <= ctrl_bank_wdata[COEF_W-1:0];
        staging_q[row].b_c <= ctrl_bank_wdata[16+:COEF_W];
      end
      if (write_ped[row]) begin
        staging_q[row].ped_s <= ctrl_bank_wdata[PED_W-1:0];
        staging_q[row].ped_c <= ctrl_bank_wdata[16+:PED_W];
      end
    end
  end

  // the copy reads staging before a write in the same cycle
  always_ff @(posedge clk) begin
    if (commit_bank_copy) begin
      active_q <= staging_q;
    end
  end

  assign bank_column_coef_s0 = active_q[rx_bank_row_s0];

  // staging read-back
  assign read_coef = staging_q[ctrl_bank_read_row];

  always_comb begin
    bank_ctrl_rdata = '0;
    unique case (ctrl_bank_read_word)
      STAGE_WORD_A: begin
        bank_ctrl_rdata[COEF_W-1:0] = read_coef.a_s;
        bank_ctrl_rdata[16+:COEF_W] = read_coef.a_c;
      end
      STAGE_WORD_B: begin
        bank_ctrl_rdata[COEF_W-1:0] = read_coef.b_s;
        bank_ctrl_rdata[16+:COEF_W] = read_coef.b_c;
      end
      STAGE_WORD_PED: begin
        bank_ctrl_rdata[PED_W-1:0] = read_coef.ped_s;
        bank_ctrl_rdata[16+:PED_W] = read_coef.ped_c;
      end
      default: ;
    endcase
  end

endmodule
