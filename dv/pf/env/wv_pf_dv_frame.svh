// lane framing CRC, one 68-bit block a word
function automatic bit [31:0] crc_block(bit [31:0] crc, bit [67:0] block);
  for (int i = 67; i >= 0; i--) begin
    bit feedback = crc[31] ^ block[i];
    crc = {crc[30:0], 1'b0};
    if (feedback) crc ^= CRC_POLYNOMIAL;
  end
  return crc;
endfunction

// the engine on the bytes of "123456789" must give the CRC-32/MPEG-2 check value 0x0376E6E7
function automatic bit crc_engine_ok();
  string text = "123456789";
  bit [31:0] crc = CRC_START;
  for (int i = 0; i < text.len(); i++) begin
    bit [7:0] symbol = text.getc(i);
    for (int b = 7; b >= 0; b--) begin
      bit feedback = crc[31] ^ symbol[b];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc ^= CRC_POLYNOMIAL;
    end
  end
  return crc == 32'h0376_E6E7;
endfunction

function automatic bit [31:0] frame_crc(bit [63:0] data[WORDS], bit [3:0] sideband[WORDS]);
  bit [31:0] crc = CRC_START;
  for (int w = 0; w < WORDS; w++) crc = crc_block(crc, {data[w], w < 8 ? sideband[w] : 4'h0});
  return crc;
endfunction

function automatic bit [31:0] carried_crc(bit [3:0] sideband[WORDS]);
  bit [31:0] value;
  for (int i = 0; i < 8; i++) value[31-4*i-:4] = sideband[8+i];
  return value;
endfunction

// one lane frame as sent, input or output
class wv_pf_frame;
  bit [63:0] data[WORDS];
  bit [3:0] sideband[WORDS];

  function new();
    for (int w = 0; w < WORDS; w++) begin
      data[w] = {4'(w), 60'h0};
      sideband[w] = 4'h0;
    end
  endfunction

  function void seal();
    bit [31:0] crc;
    for (int w = 0; w < WORDS; w++) data[w][63:60] = 4'(w);
    crc = frame_crc(data, sideband);
    for (int i = 0; i < 8; i++) sideband[8+i] = crc[31-4*i-:4];
  endfunction

  function bit crc_ok();
    return carried_crc(sideband) == frame_crc(data, sideband);
  endfunction

  function void set_tick(bit [15:0] value);
    for (int i = 0; i < 4; i++) sideband[i] = value[15-4*i-:4];
  endfunction

  function bit [15:0] tick();
    return {sideband[0], sideband[1], sideband[2], sideband[3]};
  endfunction

  function void set_lane_id(bit [3:0] value);
    sideband[4] = value;
  endfunction

  function void set_flags(bit [11:0] value);
    for (int i = 0; i < 3; i++) sideband[5+i] = value[11-4*i-:4];
  endfunction

  function bit [11:0] flags();
    return {sideband[5], sideband[6], sideband[7]};
  endfunction

  function wv_pf_frame copy();
    wv_pf_frame other = new();
    other.data = data;
    other.sideband = sideband;
    return other;
  endfunction
endclass
