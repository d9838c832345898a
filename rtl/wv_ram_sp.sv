module wv_ram_sp #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 68
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

`ifdef WV_SYNTH_MACROS
  localparam bit MAP_MACROS = 1'b1;
`else
  localparam bit MAP_MACROS = 1'b0;
`endif

  // fakeram7_128x64 geometry
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MAX_REGISTER_BITS = 4096;

  localparam bit USE_MACRO = MAP_MACROS && (DEPTH * WIDTH > MAX_REGISTER_BITS);
  localparam int unsigned MACRO_SLICES = WIDTH / MACRO_WIDTH;
  localparam int unsigned REMAINDER_WIDTH = USE_MACRO ? WIDTH % MACRO_WIDTH : WIDTH;

  if (USE_MACRO) begin : g_macro
    if (DEPTH != MACRO_DEPTH || MACRO_SLICES == 0) begin : g_no_fit
      $error("wv_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);
    end

    // upper bits in macros, one per 64-bit slice
    for (genvar slice = 0; slice < MACRO_SLICES; slice++) begin : g_slice
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (enable),
          .we_in  (write_enable),
          .addr_in(addr),
          .wd_in  (wdata[REMAINDER_WIDTH+slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (rdata[REMAINDER_WIDTH+slice*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // register array for whatever the macros do not hold
  if (REMAINDER_WIDTH > 0) begin : g_array
    logic [REMAINDER_WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (enable && write_enable) begin
        mem[addr] <= wdata[REMAINDER_WIDTH-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write_enable) begin
        rdata[REMAINDER_WIDTH-1:0] <= mem[addr];
      end
    end
  end

endmodule
