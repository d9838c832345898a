module wv_bdt_formal_props_checker
  import wv_pkg::DATA_W;
  import wv_pkg::SIDEBAND_W;
  import wv_pkg::PAYLOAD_W;
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pkg::SB_CRC_FIRST;
  import wv_pkg::APB_ADDR_W;
  import wv_pkg::APB_DATA_W;
  import wv_pkg::EPOCH_W;
  import wv_bdt_pkg::*;
#(
    parameter  int unsigned NUM_TREES  = 16,
    parameter  int unsigned TREE_DEPTH = 4,
    localparam int unsigned NUM_NODES  = (1 << TREE_DEPTH) - 1,
    localparam int unsigned NUM_LEAVES = 1 << TREE_DEPTH
) (
    input logic                                                               clk,
    input logic                                                               rst_sync_n,
    input logic                                                               rx_valid,
    input logic  [     DATA_W-1:0]                                            rx_data,
    input logic  [ SIDEBAND_W-1:0]                                            rx_sideband,
    input logic                                                               tx_valid,
    input logic  [     DATA_W-1:0]                                            tx_data,
    input logic  [ SIDEBAND_W-1:0]                                            tx_sideband,
    input logic                                                               psel,
    input logic                                                               penable,
    input logic                                                               pwrite,
    input logic  [ APB_ADDR_W-1:0]                                            paddr,
    input logic  [ APB_DATA_W-1:0]                                            pwdata,
    input logic                                                               pready,
    input logic                                                               pslverr,
    input node_t [NUM_CLASSES-1:0][NUM_TREES-1:0][ NUM_NODES-1:0]             staging_nodes,
    input logic  [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] staging_leaves,
    input logic  [NUM_CLASSES-1:0][   BIAS_W-1:0]                             staging_bias,
    input node_t [NUM_CLASSES-1:0][NUM_TREES-1:0][ NUM_NODES-1:0]             store_engine_nodes,
    input logic  [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] store_score_leaves,
    input logic  [NUM_CLASSES-1:0][   BIAS_W-1:0]                             store_score_bias,
    input logic  [ TREE_DEPTH-1:0]                                            level_copy,
    input logic                                                               leaf_copy,
    input logic                                                               bias_copy
);

  /*verilator no_inline_module*/

  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(WORDS_PER_FRAME - 1);
  localparam logic [POSITION_W:0] NO_FRAME_BEFORE = (POSITION_W + 1)'(WORDS_PER_FRAME);
  localparam int unsigned DUE_W = LATENCY + WORDS_PER_FRAME - 1;
  localparam int unsigned HOLD_DELAY = WORDS_PER_FRAME - 1 + LATENCY;
  localparam int unsigned FLAG_WORDS = SB_CRC_FIRST - RESULT_SUMMARY_FIRST - 1;
  localparam logic [FLAG_WORDS*SIDEBAND_W-1:0] FLAGS_FORWARDED = (1 << FLAGS_FORWARD_W) - 1;
  localparam logic [POSITION_W-1:0] EPOCH_WORD = POSITION_W'(RESULT_SUMMARY_FIRST);
  localparam logic [POSITION_W-1:0] EG_WORD = POSITION_W'(EG_FIRST);
  localparam logic [POSITION_W-1:0] UNCONFIGURED_WORD =
      POSITION_W'(SB_CRC_FIRST - 1 - FLAG_UNCONFIGURED / SIDEBAND_W);
  localparam int unsigned UNCONFIGURED_BIT = FLAG_UNCONFIGURED % SIDEBAND_W;

  // model groups, copied whole and read by a candidate in stage STAGE_LEVEL0 + group
  localparam int unsigned LEAF_GROUP = TREE_DEPTH;
  localparam int unsigned BIAS_GROUP = TREE_DEPTH + 1;
  localparam int unsigned NUM_GROUPS = TREE_DEPTH + 2;
  localparam int unsigned LINE_LENGTH = STAGE_LEVEL0 + BIAS_GROUP;

  typedef struct packed {
    logic [POSITION_W-1:0] position;
    logic [PAYLOAD_W-1:0]  payload;
    logic [SIDEBAND_W-1:0] sideband;
  } held_t;

  typedef struct packed {
    logic   slot;
    logic   configured;
    epoch_t epoch;
  } frame_model_t;

  typedef struct packed {
    node_t [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_NODES-1:0] nodes;
    logic [NUM_CLASSES-1:0][NUM_TREES-1:0][NUM_LEAVES-1:0][LEAF_W-1:0] leaves;
    logic [NUM_CLASSES-1:0][BIAS_W-1:0] bias;
  } model_t;

  logic                          running;
  logic         [POSITION_W-1:0] next_position;
  logic         [  POSITION_W:0] since_last_slot;
  logic         [POSITION_W-1:0] rx_index;
  logic                          slot;
  logic                          slot_first;
  logic         [POSITION_W-1:0] slot_position;
  logic                          slot_taken;
  logic                          slot_last;

  logic         [     DUE_W-1:0] due;
  logic                          word_due;
  logic         [POSITION_W-1:0] word_due_index;
  logic         [POSITION_W-1:0] tx_index;

  held_t        [  HOLD_DELAY:1] held;
  logic         [  HOLD_DELAY:1] held_slot;
  logic         [  HOLD_DELAY:1] held_taken;
  held_t                         held_due;
  logic                          slot_due;
  logic                          taken_due;
  logic         [ PAYLOAD_W-1:0] payload_mask;
  logic         [SIDEBAND_W-1:0] sideband_mask;

  logic                          commit_access;
  epoch_t                        commits;
  logic                          configured;
  epoch_t                        epoch_of_frame;
  logic                          configured_frame;
  frame_model_t                  slot_model;
  frame_model_t [ LINE_LENGTH:1] line;
  frame_model_t [  HOLD_DELAY:1] sent_frames;
  frame_model_t                  word_frame;

  model_t       [           1:0] models;
  model_t                        staging;
  model_t                        active;
  logic         [NUM_GROUPS-1:0] group_copy;
  logic         [NUM_GROUPS-1:0] tag_valid;
  epoch_t       [NUM_GROUPS-1:0] tag;

  function automatic logic [PAYLOAD_W-1:0] forwarded_payload(input logic [POSITION_W-1:0] p);
    if (p < EPOCH_WORD) begin
      return '1;
    end
    if (p < EG_WORD) begin
      return PAYLOAD_W'((64'd1 << SUMMARY_LSB) - 1);
    end
    return PAYLOAD_W'((64'd1 << EG_RESULT_LSB) - 1);
  endfunction

  function automatic logic [SIDEBAND_W-1:0] forwarded_sideband(input logic [POSITION_W-1:0] p);
    if (p < EPOCH_WORD) begin
      return '1;
    end
    if ((p == EPOCH_WORD) || (p >= POSITION_W'(SB_CRC_FIRST))) begin
      return '0;
    end
    return SIDEBAND_W'(FLAGS_FORWARDED >> (SIDEBAND_W * (POSITION_W'(SB_CRC_FIRST - 1) - p)));
  endfunction

  function automatic logic group_equal(input model_t a, input model_t b, input int unsigned group);
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int tree = 0; tree < NUM_TREES; tree++) begin
        for (int node = 0; node < NUM_NODES; node++) begin
          if ((group < TREE_DEPTH) && (node + 1 >= (1 << group)) && (node + 1 < (2 << group)) &&
              (a.nodes[class_index][tree][node] != b.nodes[class_index][tree][node])) begin
            return 1'b0;
          end
        end
        if ((group == LEAF_GROUP) && (a.leaves[class_index][tree] != b.leaves[class_index][tree]))
        begin
          return 1'b0;
        end
      end
      if ((group == BIAS_GROUP) && (a.bias[class_index] != b.bias[class_index])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // frames on the rx pins, none started in reset
  assign rx_index = rx_data[DATA_W-1-:POSITION_W];
  assign slot_first = rst_sync_n && !running && rx_valid && ({1'b0, rx_index} < since_last_slot);
  assign slot = running || slot_first;
  assign slot_position = running ? next_position : rx_index;
  assign slot_taken = slot_first || (running && rx_valid && (rx_index == next_position));
  assign slot_last = slot && (slot_position == LAST_POSITION);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      running         <= 1'b0;
      next_position   <= '0;
      since_last_slot <= NO_FRAME_BEFORE;
      due             <= '0;
    end else begin
      running       <= slot && !slot_last;
      next_position <= slot_position + 1'b1;
      if (slot_last) begin
        since_last_slot <= 1;
      end else if (since_last_slot != NO_FRAME_BEFORE) begin
        since_last_slot <= since_last_slot + 1'b1;
      end
      due <= {due[DUE_W-2:0], slot_last};
    end
  end

  always_comb begin
    word_due       = 1'b0;
    word_due_index = '0;
    for (int word = 0; word < WORDS_PER_FRAME; word++) begin
      if (due[LATENCY-1+word]) begin
        word_due       = 1'b1;
        word_due_index = POSITION_W'(word);
      end
    end
  end

  assign tx_index = tx_data[DATA_W-1-:POSITION_W];

  // fixed latency
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_sync_n |-> !tx_valid)
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("tx_valid high in reset");
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      slot_last |-> ##LATENCY tx_valid && (tx_index == '0))
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("output word 0 not on the pins %0d cycles after a word-15 slot", LATENCY);
  end

  a_words_in_order :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      tx_valid && (tx_index != LAST_POSITION) |=> tx_valid && (tx_index == $past(
      tx_index
  ) + 1'b1))
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("output frame interrupted or out of order");
  end

  a_only_due_words :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      tx_valid |-> word_due && (tx_index == word_due_index))
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("output word %0d that no frame is due to send", tx_index);
  end

  // Every slot on the pins waits, as taken, until its output word is due. Reset clears the
  // slot bits, because a frame cut by reset is not sent.
  always_ff @(posedge clk) begin
    held <= {held[HOLD_DELAY-1:1], slot_position, rx_data[PAYLOAD_W-1:0], rx_sideband};
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      held_slot  <= '0;
      held_taken <= '0;
    end else begin
      held_slot  <= {held_slot[HOLD_DELAY-1:1], slot};
      held_taken <= {held_taken[HOLD_DELAY-1:1], slot_taken};
    end
  end

  assign held_due = held[HOLD_DELAY];
  assign slot_due = held_slot[HOLD_DELAY];
  assign taken_due = held_taken[HOLD_DELAY];
  assign payload_mask = forwarded_payload(tx_index);
  assign sideband_mask = forwarded_sideband(tx_index);

  // frame hold
  a_hold_word :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      slot_due |-> tx_valid && (tx_index == held_due.position))
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("slot of word %0d not sent as word %0d", held_due.position, held_due.position);
  end

  a_hold_payload :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      tx_valid |-> ((tx_data[PAYLOAD_W-1:0] & payload_mask) ==
                    ((taken_due ? held_due.payload : '0) & payload_mask)))
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("output word %0d does not carry the payload taken in its slot", tx_index);
  end

  a_hold_sideband :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      tx_valid |-> ((tx_sideband & sideband_mask) ==
                    ((taken_due ? held_due.sideband : '0) & sideband_mask)))
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("output word %0d does not carry the sideband taken in its slot", tx_index);
  end

  // commits from the access cycle of the write, and the epoch of each frame at its first slot
  assign commit_access = rst_sync_n && psel && penable && pready && pwrite && !pslverr &&
      (paddr == ADDR_CTRL) && pwdata[CTRL_COMMIT_BIT];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      commits          <= '0;
      configured       <= 1'b0;
      epoch_of_frame   <= '0;
      configured_frame <= 1'b0;
    end else begin
      commits    <= commits + epoch_t'(commit_access);
      configured <= configured || commit_access;
      if (slot_first) begin
        epoch_of_frame   <= commits + epoch_t'(commit_access);
        configured_frame <= configured || commit_access;
      end
    end
  end

  assign slot_model = '{
          slot: slot,
          configured: slot_first ? (configured || commit_access) : configured_frame,
          epoch: slot_first ? (commits + epoch_t'(commit_access)) : epoch_of_frame
      };

  // the model of commit n is staging in its access cycle, kept by the low bit of n
  assign staging = '{nodes: staging_nodes, leaves: staging_leaves, bias: staging_bias};
  assign active = '{
          nodes: store_engine_nodes,
          leaves: store_score_leaves,
          bias: store_score_bias
      };

  always_ff @(posedge clk) begin
    if (commit_access) begin
      models[!commits[0]] <= staging;
    end
  end

  // ghost epoch tags of the groups, set by the store's copy enables
  assign group_copy = {bias_copy, leaf_copy, level_copy};

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      tag_valid <= '0;
      tag       <= '0;
      line      <= '0;
    end else begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (group_copy[group]) begin
          tag_valid[group] <= 1'b1;
          tag[group]       <= commits;
        end
      end
      line <= {line[LINE_LENGTH-1:1], slot_model};
    end
  end

  // commit atomicity, per group
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    frame_model_t reader;

    assign reader = line[STAGE_LEVEL0+group];

    a_read_epoch :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        reader.slot && reader.configured |-> tag_valid[group] && (tag[group] == reader.epoch))
    else begin
      wv_bdt_dv_pkg::error_count++;
      $error("model group %0d read by a frame of epoch %0d holds epoch %0d", group, reader.epoch,
             tag[group]);
    end

    a_read_model :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
        reader.slot && reader.configured |-> group_equal(
        active, models[reader.epoch[0]], group
    ))
    else begin
      wv_bdt_dv_pkg::error_count++;
      $error("model group %0d read by a frame of epoch %0d is not that commit's staging", group,
             reader.epoch);
    end
  end

  // frame epochs on the tx pins, word w of a frame leaving L + w cycles after its word-15 slot
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sent_frames <= '0;
    end else begin
      sent_frames <= {sent_frames[HOLD_DELAY-1:1], slot_last ? slot_model : frame_model_t'(0)};
    end
  end

  assign word_frame = sent_frames[LATENCY+tx_index];

  a_sent_epoch :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      tx_valid && (tx_index == EPOCH_WORD) |->
      tx_data[SUMMARY_LSB+EPOCH_LSB+:EPOCH_W] == word_frame.epoch)
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("output epoch %0d, frame epoch %0d", tx_data[SUMMARY_LSB+EPOCH_LSB+:EPOCH_W],
           word_frame.epoch);
  end

  a_sent_unconfigured :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      tx_valid && (tx_index == UNCONFIGURED_WORD) |->
      tx_sideband[UNCONFIGURED_BIT] == !word_frame.configured)
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("unconfigured flag does not match the frame's commits");
  end

  a_unconfigured_results :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      tx_valid && !word_frame.configured && (tx_index >= EPOCH_WORD) |->
      ((tx_index < EG_WORD) ? (tx_data[SUMMARY_LSB+:2*RESULT_W] == '0) :
                              (tx_data[EG_RESULT_LSB+:RESULT_W] == '0)))
  else begin
    wv_bdt_dv_pkg::error_count++;
    $error("unconfigured frame has a result in word %0d", tx_index);
  end

endmodule

bind wv_bdt_top wv_bdt_formal_props_checker #(
    .NUM_TREES (NUM_TREES),
    .TREE_DEPTH(TREE_DEPTH)
) u_formal_props_checker (
    .clk               (clk),
    .rst_sync_n        (rst_sync_n),
    .rx_valid          (rx_valid),
    .rx_data           (rx_data),
    .rx_sideband       (rx_sideband),
    .tx_valid          (tx_valid),
    .tx_data           (tx_data),
    .tx_sideband       (tx_sideband),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .staging_nodes     (u_model_store.staging_nodes),
    .staging_leaves    (u_model_store.staging_leaves),
    .staging_bias      (u_model_store.staging_bias),
    .store_engine_nodes(store_engine_nodes),
    .store_score_leaves(store_score_leaves),
    .store_score_bias  (store_score_bias),
    .level_copy        (u_model_store.level_copy),
    .leaf_copy         (u_model_store.leaf_copy),
    .bias_copy         (u_model_store.bias_copy)
);
