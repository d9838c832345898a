package wv_crc_pkg;

  import wv_pkg::CRC_W;
  import wv_pkg::CRC_MSG_W;

  // one 68-bit block step, unrolled
  // Row i selects the state and block bits whose parity gives bit i of the next state, so the
  // step is a flat parity tree instead of 68 chained shifts.
  localparam logic [CRC_W-1:0][CRC_W-1:0] CRC_STATE_TAPS = {
    32'hF5A72D81,
    32'h7AD396C0,
    32'h3D69CB60,
    32'h1EB4E5B0,
    32'h8F5A72D8,
    32'hC7AD396C,
    32'h9671B137,
    32'h4B38D89B,
    32'h259C6C4D,
    32'hE7691BA7,
    32'h0613A052,
    32'h0309D029,
    32'h0184E814,
    32'h00C2740A,
    32'h80613A05,
    32'h40309D02,
    32'h55BF6300,
    32'h2ADFB180,
    32'h156FD8C0,
    32'h0AB7EC60,
    32'h70FCDBB1,
    32'h4DD94059,
    32'hD34B8DAD,
    32'hE9A5C6D6,
    32'h0175CEEA,
    32'h751DCAF4,
    32'hBA8EE57A,
    32'hA8E05F3C,
    32'h21D7021F,
    32'h90EB810F,
    32'h3DD2ED06,
    32'hEB4E5B02
  };

  localparam logic [CRC_W-1:0][CRC_MSG_W-1:0] CRC_BLOCK_TAPS = {
    68'hF5A72D812FB808B20,
    68'h7AD396C097DC04590,
    68'h3D69CB604BEE022C8,
    68'h1EB4E5B025F701164,
    68'h8F5A72D812FB808B2,
    68'hC7AD396C097DC0459,
    68'h9671B1372B06E890C,
    68'h4B38D89B958374486,
    68'h259C6C4DCAC1BA243,
    68'hE7691BA7CAD8D5A01,
    68'h0613A052CAD462620,
    68'h0309D029656A31310,
    68'h0184E814B2B518988,
    68'h00C2740A595A8C4C4,
    68'h80613A052CAD46262,
    68'h40309D029656A3131,
    68'h55BF63006493593B8,
    68'h2ADFB1803249AC9DC,
    68'h156FD8C01924D64EE,
    68'h0AB7EC600C926B277,
    68'h70FCDBB129F13D21B,
    68'h4DD94059BB409622D,
    68'hD34B8DADF21843A36,
    68'hE9A5C6D6F90C21D1B,
    68'h0175CEEA533E185AD,
    68'h751DCAF40627049F6,
    68'hBA8EE57A0313824FB,
    68'hA8E05F3C2E31C995D,
    68'h21D7021F38A0EC78E,
    68'h90EB810F9C50763C7,
    68'h3DD2ED06E19033AC3,
    68'hEB4E5B025F7011641
  };

  function automatic logic [CRC_W-1:0] crc32_step(input logic [CRC_W-1:0] crc,
                                                  input logic [CRC_MSG_W-1:0] block);
    logic [CRC_W-1:0] next_crc;
    for (int bit_index = 0; bit_index < CRC_W; bit_index++) begin
      next_crc[bit_index] = ^(crc & CRC_STATE_TAPS[bit_index]) ^
          ^(block & CRC_BLOCK_TAPS[bit_index]);
    end
    return next_crc;
  endfunction

endpackage
