module wv_framer
  import wv_pkg::*;
#(
    parameter bit EG_EN = 1'b1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       engine_framer_valid,
    input  logic      [     ROW_W-1:0] engine_framer_row,
    input  logic      [      ET_W-1:0] engine_framer_e_sum,
    input  logic      [      ET_W-1:0] engine_framer_f_sum,
    input  tick_rec_t                  hold_engine_rec,
    input  logic      [      HT_W-1:0] cand_framer_ht,
    input  jet_cand_t [  LIST_LEN-1:0] jet_framer_list,
    input  logic                       jet_framer_done,
    // the e/gamma list is left unused when EG_EN is 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  cand_t     [  LIST_LEN-1:0] eg_framer_list,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [SIDEBAND_W-1:0] ctrl_framer_tx_lane_id,
    output logic                       framer_ctrl_frame_sent,
    output logic                       tx_valid,
    output logic      [    DATA_W-1:0] tx_data,
    output logic      [SIDEBAND_W-1:0] tx_sideband
);

  localparam int unsigned SUMMARY_W = 28;
  localparam int unsigned INDEX_W = $clog2(WORDS_PER_FRAME);

  logic                                            core_row_s1;
  logic            [      ET_W-1:0]                region_et_s2;
  logic            [      ET_W-1:0]                em_et_s2;
  tick_rec_t                                       record_s2;

  status_summary_t                                 status_s2;
  logic            [  LIST_LEN-1:0][SUMMARY_W-1:0] summary_s2;
  jet_word_t       [  LIST_LEN-1:0]                jet_words_s2;
  logic            [   FLAGS_W-1:0]                flags_s2;
  logic                                            load_s2;

  logic                                            sending_s3;
  logic            [   INDEX_W-1:0]                index_s3;
  logic            [  LIST_LEN-1:1][PAYLOAD_W-1:0] jet_payload_s3;
  logic            [  LIST_LEN-1:0][PAYLOAD_W-1:0] eg_payload_s3;
  logic            [    TICK_W-1:0]                tick_s3;
  logic            [SIDEBAND_W-1:0]                lane_id_s3;
  logic            [   FLAGS_W-1:0]                flags_s3;
  logic            [     CRC_W-1:0]                crc_s3;

  logic            [ PAYLOAD_W-1:0]                payload_s3;
  logic            [SIDEBAND_W-1:0]                sideband_s3;
  logic            [ PAYLOAD_W-1:0]                crc_even_payload_s3;
  logic            [ PAYLOAD_W-1:0]                crc_odd_payload_s3;

  logic                                            tx_valid_s4;
  logic            [    DATA_W-1:0]                tx_data_s4;
  logic            [SIDEBAND_W-1:0]                tx_sideband_s4;
  logic                                            frame_sent_s4;

  // region sums over the core rows
  assign core_row_s1 = engine_framer_valid && (engine_framer_row >= ROW_W'(CORE_FIRST)) &&
      (engine_framer_row <= ROW_W'(CORE_LAST));

  always_ff @(posedge clk) begin
    if (core_row_s1) begin
      region_et_s2 <= (engine_framer_row == ROW_W'(CORE_FIRST) ? '0 : region_et_s2) +
          engine_framer_e_sum;
      em_et_s2 <= (engine_framer_row == ROW_W'(CORE_FIRST) ? '0 : em_et_s2) + engine_framer_f_sum;
    end
  end

  // the hold moves on to the next tick before the lists are final
  always_ff @(posedge clk) begin
    if (engine_framer_valid && (engine_framer_row == ROW_W'(CORE_LAST))) begin
      record_s2 <= hold_engine_rec;
    end
  end

  // frame contents
  assign load_s2 = jet_framer_done;

  always_comb begin
    status_s2 = '{
        moved: record_s2.moved,
        stretched: record_s2.stretched,
        adopted: record_s2.adopted,
        configured: record_s2.configured,
        epoch: record_s2.epoch,
        out_of_sync: record_s2.out_of_sync,
        lane_fail: record_s2.lane_fail
    };
    summary_s2 = '0;
    summary_s2[0] = SUMMARY_W'(region_et_s2);
    summary_s2[1] = SUMMARY_W'(em_et_s2);
    summary_s2[2] = SUMMARY_W'(cand_framer_ht);
    summary_s2[3] = SUMMARY_W'(status_s2);

    flags_s2 = '0;
    flags_s2[FLAG_LANE_ERROR] = |record_s2.lane_fail;
    flags_s2[FLAG_ADOPTED] = record_s2.adopted;
    flags_s2[FLAG_STRETCHED] = record_s2.stretched;
    flags_s2[FLAG_UNCONFIGURED] = !record_s2.configured;
    flags_s2[FLAG_MOVED] = record_s2.moved;

    for (int k = 0; k < LIST_LEN; k++) begin
      jet_words_s2[k] = '{
          summary: summary_s2[k],
          reserved: 1'b0,
          valid: jet_framer_list[k].valid,
          sat: jet_framer_list[k].sat,
          col: jet_framer_list[k].col,
          row: jet_framer_list[k].row,
          value: jet_framer_list[k].value
      };
    end
  end

  // frame store, word 0 goes straight to the output register
  always_ff @(posedge clk) begin
    if (load_s2) begin
      for (int k = 1; k < LIST_LEN; k++) begin
        jet_payload_s3[k] <= jet_words_s2[k];
      end
      tick_s3    <= record_s2.tick;
      lane_id_s3 <= ctrl_framer_tx_lane_id;
      flags_s3   <= flags_s2;
    end
  end

  if (EG_EN) begin : g_eg
    eg_word_t [LIST_LEN-1:0] eg_words_s2;

    always_comb begin
      for (int k = 0; k < LIST_LEN; k++) begin
        eg_words_s2[k] = '{
            reserved: '0,
            valid: eg_framer_list[k].valid,
            iso: eg_framer_list[k].iso,
            sat: eg_framer_list[k].sat,
            col: eg_framer_list[k].col,
            row: eg_framer_list[k].row,
            f3: eg_framer_list[k].f3,
            value: eg_framer_list[k].value[G_W-1:0]
        };
      end
    end

    always_ff @(posedge clk) begin
      if (load_s2) begin
        for (int k = 0; k < LIST_LEN; k++) begin
          eg_payload_s3[k] <= eg_words_s2[k];
        end
      end
    end
  end else begin : g_no_eg
    assign eg_payload_s3 = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending_s3 <= 1'b0;
      index_s3   <= '0;
    end else if (load_s2) begin
      sending_s3 <= 1'b1;
      index_s3   <= INDEX_W'(1);
    end else if (sending_s3) begin
      sending_s3 <= index_s3 != INDEX_W'(WORDS_PER_FRAME - 1);
      index_s3   <= index_s3 + INDEX_W'(1);
    end
  end

  // word and sideband nibble of the word being sent
  always_comb begin
    payload_s3 = '0;
    for (int w = 1; w < LIST_LEN; w++) begin
      if (index_s3 == INDEX_W'(w)) begin
        payload_s3 = jet_payload_s3[w];
      end
    end
    for (int w = 0; w < LIST_LEN; w++) begin
      if (index_s3 == INDEX_W'(LIST_LEN + w)) begin
        payload_s3 = eg_payload_s3[w];
      end
    end
    sideband_s3 = frame_nibble(index_s3, tick_s3, lane_id_s3, flags_s3, crc_s3);
  end

  // CRC over the stored frame, two words a cycle, done before word 8 leaves
  always_comb begin
    crc_even_payload_s3 = '0;
    crc_odd_payload_s3  = '0;
    for (int pair = 1; pair < LIST_LEN / 2; pair++) begin
      if (index_s3 == INDEX_W'(pair)) begin
        crc_even_payload_s3 = jet_payload_s3[2*pair];
        crc_odd_payload_s3  = jet_payload_s3[2*pair+1];
      end
    end
    for (int pair = 0; pair < LIST_LEN / 2; pair++) begin
      if (index_s3 == INDEX_W'(LIST_LEN / 2 + pair)) begin
        crc_even_payload_s3 = eg_payload_s3[2*pair];
        crc_odd_payload_s3  = eg_payload_s3[2*pair+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_s2) begin
      crc_s3 <= wv_crc_pkg::crc32_step(
          wv_crc_pkg::crc32_step(
              CRC_INIT,
              {
                4'd0,
                PAYLOAD_W'(jet_words_s2[0]),
                frame_nibble(INDEX_W'(0), record_s2.tick, ctrl_framer_tx_lane_id, flags_s2, '0)
              }
          ),
          {
            4'd1,
            PAYLOAD_W'(jet_words_s2[1]),
            frame_nibble(INDEX_W'(1), record_s2.tick, ctrl_framer_tx_lane_id, flags_s2, '0)
          }
      );
    end else if (sending_s3 && (index_s3 < INDEX_W'(WORDS_PER_FRAME / 2))) begin
      crc_s3 <= wv_crc_pkg::crc32_step(
          wv_crc_pkg::crc32_step(
              crc_s3,
              {
                {index_s3[INDEX_W-2:0], 1'b0},
                crc_even_payload_s3,
                frame_nibble({index_s3[INDEX_W-2:0], 1'b0}, tick_s3, lane_id_s3, flags_s3, '0)
              }
          ),
          {
            {index_s3[INDEX_W-2:0], 1'b1},
            crc_odd_payload_s3,
            frame_nibble({index_s3[INDEX_W-2:0], 1'b1}, tick_s3, lane_id_s3, flags_s3, '0)
          }
      );
    end
  end

  // output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_s4   <= 1'b0;
      frame_sent_s4 <= 1'b0;
    end else begin
      tx_valid_s4   <= load_s2 || sending_s3;
      frame_sent_s4 <= load_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s2) begin
      tx_data_s4     <= {INDEX_W'(0), PAYLOAD_W'(jet_words_s2[0])};
      tx_sideband_s4 <= record_s2.tick[TICK_W-1-:SIDEBAND_W];
    end else if (sending_s3) begin
      tx_data_s4     <= {index_s3, payload_s3};
      tx_sideband_s4 <= sideband_s3;
    end
  end

  assign tx_valid               = tx_valid_s4;
  assign tx_data                = tx_data_s4;
  assign tx_sideband            = tx_sideband_s4;
  assign framer_ctrl_frame_sent = frame_sent_s4;

  function automatic logic [SIDEBAND_W-1:0] frame_nibble(
      input logic [INDEX_W-1:0] index, input logic [TICK_W-1:0] tick,
      input logic [SIDEBAND_W-1:0] lane_id, input logic [FLAGS_W-1:0] flags,
      input logic [CRC_W-1:0] crc);
    logic [SIDEBAND_W-1:0] nibble;
    unique case (index)
      4'd0: nibble = tick[15:12];
      4'd1: nibble = tick[11:8];
      4'd2: nibble = tick[7:4];
      4'd3: nibble = tick[3:0];
      4'd4: nibble = lane_id;
      4'd5: nibble = flags[11:8];
      4'd6: nibble = flags[7:4];
      4'd7: nibble = flags[3:0];
      4'd8: nibble = crc[31:28];
      4'd9: nibble = crc[27:24];
      4'd10: nibble = crc[23:20];
      4'd11: nibble = crc[19:16];
      4'd12: nibble = crc[15:12];
      4'd13: nibble = crc[11:8];
      4'd14: nibble = crc[7:4];
      default: nibble = crc[3:0];
    endcase
    return nibble;
  endfunction

endmodule
