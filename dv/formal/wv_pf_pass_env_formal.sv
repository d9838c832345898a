module wv_pf_pass_env_formal
  import wv_pkg::WORDS_PER_FRAME;
  import wv_pf_pkg::*;
#(
    parameter int unsigned SPAN = TX_CYCLE + WORDS_PER_FRAME - 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start_r1,
    input  charged_out_t                      charged_r7,
    input  logic                              final_valid,
    input  logic         [OBJECT_INDEX_W-1:0] final_index,
    output logic         [          SPAN-1:0] start_line
);

  // cycles from the start pulse in p + 1 to each input of the framer
  localparam int unsigned CHARGED_DELAY = STAGE_CHARGED_OUT - 1;
  localparam int unsigned NEUTRAL_DELAY = HANDOFF_CYCLE + 5;

  logic started = 1'b0;
  logic recent_start;
  logic charged_due;
  logic [TRACK_INDEX_W-1:0] charged_due_index;
  logic neutral_due;
  logic [OBJECT_INDEX_W-1:0] neutral_due_index;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // start_line[d] is high when the start pulse came d cycles ago, element 0 being this cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_line[SPAN-1:1] <= '0;
    end else begin
      start_line[SPAN-1:1] <= start_line[SPAN-2:0];
    end
  end

  assign start_line[0] = start_r1;

  always_comb begin
    recent_start = 1'b0;
    for (int age = 1; age < WORDS_PER_FRAME; age++) begin
      recent_start = recent_start || start_line[age];
    end

    charged_due = 1'b0;
    charged_due_index = '0;
    for (int track = 0; track < NUM_TRACKS; track++) begin
      if (start_line[CHARGED_DELAY+track]) begin
        charged_due = 1'b1;
        charged_due_index = TRACK_INDEX_W'(track);
      end
    end

    neutral_due = 1'b0;
    neutral_due_index = '0;
    for (int object = 0; object < NUM_OBJECTS; object++) begin
      if (start_line[NEUTRAL_DELAY+object]) begin
        neutral_due = 1'b1;
        neutral_due_index = OBJECT_INDEX_W'(object);
      end
    end
  end

  // What the front, the pass core and the finalizer guarantee: passes at least 16 cycles
  // apart, charged candidate j in p + 7 + j and neutral candidate i in p + 28 + i.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!(start_r1 && recent_start));
      assume (charged_r7.valid == charged_due);
      assume (!charged_due || (charged_r7.index == charged_due_index));
      assume (final_valid == neutral_due);
      assume (!neutral_due || (final_index == neutral_due_index));
    end
  end

  // passes in flight are at least 16 cycles apart, stated in full for the induction
  always_comb begin
    if (rst_n) begin
      for (int age = 1; age < SPAN; age++) begin
        for (int later = age + 1; later < SPAN; later++) begin
          if (later < age + WORDS_PER_FRAME) begin
            assert (!(start_line[age] && start_line[later]));
          end
        end
      end
    end
  end

endmodule
