module wv_bdt_em_divider
  import wv_bdt_pkg::G_W;
  import wv_bdt_pkg::EM_FRACTION_W;
(
    input  logic                     clk,
    input  logic                     features_divider_load_x1,
    input  logic                     features_divider_load_x2,
    input  logic                     features_divider_load_x3,
    input  logic                     features_divider_load_x4,
    input  logic [          G_W-1:0] features_divider_divisor_x1,
    input  logic [          G_W-1:0] features_divider_dividend_x1,
    output logic [          G_W-1:0] divider_features_divisor_x5,
    output logic [EM_FRACTION_W-1:0] divider_features_fraction_x5
);

  localparam int unsigned DIGIT_W = 2;
  localparam int unsigned DIGIT_MAX = (1 << DIGIT_W) - 1;
  localparam int unsigned SCALED_W = G_W + DIGIT_W;
  localparam int unsigned DIFFERENCE_W = SCALED_W + 1;

  typedef struct packed {
    logic [G_W-1:0]      divisor;
    logic [SCALED_W-1:0] triple;
    logic [G_W-1:0]      remainder;
  } divide_state_t;

  typedef struct packed {
    logic [DIGIT_W-1:0] digit;
    logic [G_W-1:0]     remainder;
  } step_t;

  logic          [ SCALED_W-1:0] triple_x1;
  logic          [      G_W-1:0] remainder_x1;

  divide_state_t                 state_x2;
  step_t                         step_x2;

  divide_state_t                 state_x3;
  logic          [  DIGIT_W-1:0] quotient_x3;
  step_t                         step_x3;

  divide_state_t                 state_x4;
  logic          [2*DIGIT_W-1:0] quotient_x4;
  step_t                         step_x4;

  divide_state_t                 state_x5;
  logic          [3*DIGIT_W-1:0] quotient_x5;
  logic          [  DIGIT_W-1:0] digit_x5;

  // two quotient bits from G, 2G and 3G compared in parallel
  function automatic step_t divide_step(input divide_state_t state);
    logic [SCALED_W-1:0] scaled;
    logic [DIFFERENCE_W-1:0] less_one;
    logic [DIFFERENCE_W-1:0] less_two;
    logic [DIFFERENCE_W-1:0] less_three;
    step_t step;
    scaled = {state.remainder, DIGIT_W'(0)};
    less_one = DIFFERENCE_W'(scaled) - DIFFERENCE_W'(state.divisor);
    less_two = DIFFERENCE_W'(scaled) - DIFFERENCE_W'({state.divisor, 1'b0});
    less_three = DIFFERENCE_W'(scaled) - DIFFERENCE_W'(state.triple);
    if (!less_three[DIFFERENCE_W-1]) begin
      step = '{digit: DIGIT_W'(DIGIT_MAX), remainder: less_three[G_W-1:0]};
    end else if (!less_two[DIFFERENCE_W-1]) begin
      step = '{digit: DIGIT_W'(2), remainder: less_two[G_W-1:0]};
    end else if (!less_one[DIFFERENCE_W-1]) begin
      step = '{digit: DIGIT_W'(1), remainder: less_one[G_W-1:0]};
    end else begin
      step = '{digit: '0, remainder: scaled[G_W-1:0]};
    end
    return step;
  endfunction

  // 3G and the first remainder
  assign triple_x1 = {features_divider_divisor_x1, 1'b0} + SCALED_W'(features_divider_divisor_x1);

  // A remainder equal to G gives digit 3 in every step, so F3 >= G starts from G and comes out
  // as 255 with no saturation flag down the pipeline.
  assign remainder_x1 = (features_divider_dividend_x1 >= features_divider_divisor_x1) ?
      features_divider_divisor_x1 : features_divider_dividend_x1;

  always_ff @(posedge clk) begin
    if (features_divider_load_x1) begin
      state_x2 <= '{
          divisor: features_divider_divisor_x1,
          triple: triple_x1,
          remainder: remainder_x1
      };
    end
  end

  // quotient bits 7:6
  assign step_x2 = divide_step(state_x2);

  always_ff @(posedge clk) begin
    if (features_divider_load_x2) begin
      state_x3 <= '{
          divisor: state_x2.divisor,
          triple: state_x2.triple,
          remainder: step_x2.remainder
      };
      quotient_x3 <= step_x2.digit;
    end
  end

  // quotient bits 5:4
  assign step_x3 = divide_step(state_x3);

  always_ff @(posedge clk) begin
    if (features_divider_load_x3) begin
      state_x4 <= '{
          divisor: state_x3.divisor,
          triple: state_x3.triple,
          remainder: step_x3.remainder
      };
      quotient_x4 <= {quotient_x3, step_x3.digit};
    end
  end

  // quotient bits 3:2
  assign step_x4 = divide_step(state_x4);

  always_ff @(posedge clk) begin
    if (features_divider_load_x4) begin
      state_x5 <= '{
          divisor: state_x4.divisor,
          triple: state_x4.triple,
          remainder: step_x4.remainder
      };
      quotient_x5 <= {quotient_x4, step_x4.digit};
    end
  end

  // quotient bits 1:0
  assign digit_x5 = divide_step(state_x5).digit;

  // G of zero runs like a saturated quotient, and is cleared here
  assign divider_features_divisor_x5 = state_x5.divisor;
  assign divider_features_fraction_x5 = (state_x5.divisor == '0) ? '0 : {quotient_x5, digit_x5};

endmodule
