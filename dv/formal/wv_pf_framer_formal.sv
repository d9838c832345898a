module wv_pf_framer_formal
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::FLAGS_W;
  import wv_pkg::PAYLOAD_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_bdt_pkg::POSITION_W;
  import wv_pf_pkg::*;
#(
    parameter int unsigned TOP_DEPTH = 15,
    parameter int unsigned CHARGED_DEPTH = 13
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     start_r1,
    input pass_header_t                                             header_r1,
    input charged_out_t                                             charged_r7,
    input logic                                                     final_valid,
    input logic         [       OBJECT_INDEX_W-1:0]                 final_index,
    input candidate_t                                               final_candidate,
    input logic                                                     frame_out,
    input logic                                                     tx_valid,
    input logic         [               DATA_W-1:0]                 tx_data,
    input logic         [           SIDEBAND_W-1:0]                 tx_sideband,
    input logic         [                      1:0]                 header_pending,
    input logic                                                     header_write_select,
    input logic                                                     header_read_select,
    input pass_header_t [                      1:0]                 header_store,
    input candidate_t   [           NUM_TRACKS-1:0]                 charged_store,
    input logic                                                     load_active,
    input logic         [$clog2(CHARGED_WORDS)-1:0]                 load_word,
    input candidate_t                                               even_candidate,
    input logic         [              TOP_DEPTH:0]                 hold_valid,
    input logic         [           POSITION_W-1:0]                 crc_position,
    input logic         [              TOP_DEPTH:0][ PAYLOAD_W-1:0] hold_payload,
    input logic         [          CHARGED_DEPTH:0][SIDEBAND_W-1:0] hold_sideband
);

  localparam int unsigned SPAN = TX_CYCLE + WORDS_PER_FRAME - 1;
  localparam int unsigned TX_DELAY = TX_CYCLE - 1;
  localparam int unsigned WORD_INDEX_W = $clog2(CHARGED_WORDS);
  localparam int unsigned CHARGED_DELAY = STAGE_CHARGED_OUT - 1;
  localparam int unsigned NEUTRAL_DELAY = HANDOFF_CYCLE + 5;
  localparam int unsigned AGE_W = $clog2(SPAN + 1);
  localparam int unsigned HEADER_NIBBLES = CHARGED_WORDS;

  logic [SPAN-1:0] start_line;

  // left undriven, so the solver picks it freely in every cycle
  logic watch_now;

  logic [TRACK_INDEX_W-1:0] watch_charged;
  logic [OBJECT_INDEX_W-1:0] watch_neutral;
  logic watching;
  logic [AGE_W-1:0] age;
  pass_header_t record_header;
  candidate_t record_charged;
  candidate_t record_neutral;
  logic [FLAGS_W-1:0] record_flags;
  logic [HEADER_NIBBLES-1:0][SIDEBAND_W-1:0] record_nibbles;

  logic word_due;
  logic [POSITION_W-1:0] word_due_index;
  logic [POSITION_W-1:0] tx_index;
  logic watched_word;
  logic [POSITION_W-1:0] watched_index;
  logic [CAND_W-1:0] tx_low;
  logic [CAND_W-1:0] tx_high;
  logic [POSITION_W-1:0] charged_word;
  logic [POSITION_W-1:0] neutral_word;
  logic last_word_sent;
  logic watch_entry;
  logic [1:0] pending_passes;
  logic later_pending;

  // passes as the neighbours hand them over
  wv_pf_pass_env_formal #(
      .SPAN(SPAN)
  ) u_env (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_r1   (start_r1),
      .charged_r7 (charged_r7),
      .final_valid(final_valid),
      .final_index(final_index),
      .start_line (start_line)
  );

  // word w of a pass leaves in p + 37 + w
  always_comb begin
    word_due = 1'b0;
    word_due_index = '0;
    for (int word = 0; word < WORDS_PER_FRAME; word++) begin
      if (start_line[TX_DELAY+word]) begin
        word_due = 1'b1;
        word_due_index = POSITION_W'(word);
      end
    end
  end

  assign tx_index = tx_data[DATA_W-1-:POSITION_W];

  always_comb begin
    if (!rst_n) begin
      assert (!tx_valid);
    end else begin
      assert (tx_valid == word_due);
      assert (!tx_valid || (tx_index == word_due_index));
      assert (frame_out == (tx_valid && (tx_index == '0)));
    end
  end

  // One pass, one charged and one neutral candidate of it, chosen freely, are followed to
  // the pins. The candidate indices are fixed for the whole run.
  always_ff @(posedge clk) begin
    watch_charged <= watch_charged;
    watch_neutral <= watch_neutral;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching <= 1'b0;
      age      <= '0;
    end else if (!watching && start_r1 && watch_now) begin
      watching <= 1'b1;
      age      <= AGE_W'(1);
    end else if (watching) begin
      watching <= age != AGE_W'(SPAN - 1);
      age      <= age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!watching && start_r1 && watch_now) begin
      record_header <= header_r1;
      watch_entry   <= header_write_select;
    end
    if (watching && (age == AGE_W'(CHARGED_DELAY) + AGE_W'(watch_charged))) begin
      record_charged <= charged_r7.candidate;
    end
    if (watching && (age == AGE_W'(NEUTRAL_DELAY) + AGE_W'(watch_neutral))) begin
      record_neutral <= final_candidate;
    end
  end

  always_comb begin
    record_flags = '0;
    record_flags[FLAG_LANE_ERROR] = record_header.lane_error;
    record_flags[FLAG_CALO_ERROR] = record_header.calo_error;
    record_flags[FLAG_TRACK_MISSING] = record_header.track_missing;
    record_flags[FLAG_TRACK_ERROR] = record_header.track_error;
    record_flags[FLAG_NO_VERTEX] = record_header.no_vertex;
  end

  // tick in words 0 to 3, lane id in word 4, flags in words 5 to 7, most significant first
  assign record_nibbles = {record_header.tick, record_header.out_lane_id, record_flags};

  assign watched_word = watching && (age >= AGE_W'(TX_DELAY)) &&
      (age < AGE_W'(TX_DELAY + WORDS_PER_FRAME));
  assign watched_index = POSITION_W'(age - AGE_W'(TX_DELAY));
  assign tx_low = tx_data[CAND_W-1:0];
  assign tx_high = tx_data[2*CAND_W-1:CAND_W];
  assign charged_word = POSITION_W'(watch_charged >> 1);
  assign neutral_word = POSITION_W'(NEUTRAL_FIRST_WORD) + POSITION_W'(watch_neutral >> 1);

  always_comb begin
    if (rst_n && watched_word) begin
      assert (tx_valid && (tx_index == watched_index));
      if (watched_index < POSITION_W'(CHARGED_WORDS)) begin
        assert (tx_sideband == record_nibbles[3'(CHARGED_WORDS-1)-watched_index[2:0]]);
      end
      if (watched_index == charged_word) begin
        assert ((watch_charged[0] ? tx_high : tx_low) == record_charged);
      end
      if (watched_index == neutral_word) begin
        assert ((watch_neutral[0] ? tx_high : tx_low) == record_neutral);
      end
    end
  end

  // The framer's state follows the passes in flight, and the watched pass's header and
  // candidates sit where the schedule puts them. This closes the induction at a small depth.
  localparam int unsigned HEADER_LAST = CHARGED_DELAY + NUM_TRACKS + CHARGED_WORDS - 1;
  localparam int unsigned LOAD_FIRST = CHARGED_DELAY + NUM_TRACKS;
  localparam int unsigned CRC_DEPTH = WORDS_PER_FRAME - wv_pkg::SB_CRC_FIRST;

  always_comb begin
    pending_passes = '0;
    later_pending  = 1'b0;
    for (int past = 1; past <= HEADER_LAST; past++) begin
      pending_passes = pending_passes + 2'(start_line[past]);
      if (watching && (past > int'(age)) && start_line[past]) begin
        later_pending = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int depth = 0; depth <= TOP_DEPTH; depth++) begin
        logic expected;
        expected = 1'b0;
        for (int word = 0; word < WORDS_PER_FRAME; word++) begin
          if (start_line[TX_DELAY+word-depth] &&
              ((word < CHARGED_WORDS) ? (depth <= CHARGED_DEPTH) :
                                        (depth <= TOP_DEPTH + CHARGED_WORDS - word))) begin
            expected = 1'b1;
          end
        end
        assert (hold_valid[depth] == expected);
      end

      for (int word = 0; word < WORDS_PER_FRAME; word++) begin
        if (start_line[TX_DELAY+word-CRC_DEPTH]) begin
          assert (crc_position == POSITION_W'(word));
        end
      end

      assert (load_active == (|start_line[LOAD_FIRST+:CHARGED_WORDS]));
      for (int word = 0; word < CHARGED_WORDS; word++) begin
        if (start_line[LOAD_FIRST+word]) begin
          assert (load_word == WORD_INDEX_W'(word));
        end
      end

      assert ((header_pending[0] + header_pending[1]) == pending_passes);
      assert ((header_write_select == header_read_select) == (pending_passes != 2'd1));
      if (pending_passes != '0) begin
        assert (header_pending[header_read_select]);
      end

      if (watching) begin
        assert ((age != '0) && (age < AGE_W'(SPAN)));
        assert (start_line[age]);
      end
      if (watching && (age <= AGE_W'(HEADER_LAST))) begin
        assert (header_pending[watch_entry]);
        assert (header_store[watch_entry] == record_header);
        assert ((header_read_select == watch_entry) == !later_pending);
      end
      if (watching && (age > AGE_W'(CHARGED_DELAY) + AGE_W'(watch_charged)) &&
          (age <= AGE_W'(LOAD_FIRST) + AGE_W'(charged_word))) begin
        assert (charged_store[watch_charged] == record_charged);
      end
      if (watching && !watch_neutral[0] &&
          (age == AGE_W'(NEUTRAL_DELAY) + AGE_W'(watch_neutral) + AGE_W'(1))) begin
        assert (even_candidate == record_neutral);
      end

      for (int depth = 0; depth <= TOP_DEPTH; depth++) begin
        if (watching && (int'(age) + depth >= TX_DELAY) &&
            (int'(age) + depth < TX_DELAY + WORDS_PER_FRAME) && hold_valid[depth]) begin
          logic [POSITION_W-1:0] word;
          word = POSITION_W'(int'(age) + depth - TX_DELAY);
          if ((word < POSITION_W'(CHARGED_WORDS)) && (depth <= CHARGED_DEPTH)) begin
            assert (hold_sideband[depth] == record_nibbles[3'(CHARGED_WORDS-1)-word[2:0]]);
          end
          if (word == charged_word) begin
            assert (hold_payload[depth][CAND_W*watch_charged[0]+:CAND_W] == record_charged);
          end
          if (word == neutral_word) begin
            assert (hold_payload[depth][CAND_W*watch_neutral[0]+:CAND_W] == record_neutral);
          end
        end
      end
    end
  end

  // reachability, a watched frame right behind another
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_word_sent <= 1'b0;
    end else begin
      last_word_sent <= tx_valid && (tx_index == POSITION_W'(WORDS_PER_FRAME - 1));
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (watched_word && (watched_index == '0) && last_word_sent);
    end
  end

endmodule

bind wv_pf_framer wv_pf_framer_formal #(
    .TOP_DEPTH    (TOP_DEPTH),
    .CHARGED_DEPTH(CHARGED_DEPTH)
) u_framer_formal (
    .clk                (clk),
    .rst_n              (rst_n),
    .start_r1           (front_framer_start_r1),
    .header_r1          (front_framer_header_r1),
    .charged_r7         (core_framer_charged_r7),
    .final_valid        (final_framer_valid),
    .final_index        (final_framer_index),
    .final_candidate    (final_framer_candidate),
    .frame_out          (framer_ctrl_frame_out),
    .tx_valid           (tx_valid),
    .tx_data            (tx_data),
    .tx_sideband        (tx_sideband),
    .header_pending     (header_pending),
    .header_write_select(header_write_select),
    .header_read_select (header_read_select),
    .header_store       (header_store),
    .charged_store      (charged_store),
    .load_active        (load_active_r23),
    .load_word          (load_word_r23),
    .even_candidate     (even_candidate),
    .hold_valid         (hold_valid),
    .crc_position       (crc_position),
    .hold_payload       (hold_payload),
    .hold_sideband      (hold_sideband)
);
