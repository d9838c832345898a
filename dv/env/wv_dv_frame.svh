// one lane or output frame
class wv_frame;
  bit [63:0] data[WORDS];
  bit [3:0] sideband[WORDS];

  function bit [31:0] compute_crc();
    bit [31:0] crc = CRC_START;
    for (int w = 0; w < WORDS; w++) begin
      bit [67:0] block;
      block = {data[w], (w < 8) ? sideband[w] : 4'h0};
      for (int i = 67; i >= 0; i--) begin
        bit feedback;
        feedback = crc[31] ^ block[i];
        crc = {crc[30:0], 1'b0};
        if (feedback) crc = crc ^ CRC_POLYNOMIAL;
      end
    end
    return crc;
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

  function bit [3:0] lane_id();
    return sideband[4];
  endfunction

  function void set_flags(bit [11:0] value);
    for (int i = 0; i < 3; i++) sideband[5+i] = value[11-4*i-:4];
  endfunction

  function bit [11:0] flags();
    return {sideband[5], sideband[6], sideband[7]};
  endfunction

  function void seal();
    bit [31:0] crc;
    crc = compute_crc();
    for (int i = 0; i < 8; i++) sideband[8+i] = crc[31-4*i-:4];
  endfunction

  function bit [31:0] crc_field();
    bit [31:0] value;
    for (int i = 0; i < 8; i++) value[31-4*i-:4] = sideband[8+i];
    return value;
  endfunction

  function bit crc_ok();
    return crc_field() == compute_crc();
  endfunction

  function bit [3:0] word_index(int w);
    return data[w][63:60];
  endfunction

  function bit [59:0] payload(int w);
    return data[w][59:0];
  endfunction

  function wv_frame copy();
    wv_frame other = new();
    other.data = data;
    other.sideband = sideband;
    return other;
  endfunction
endclass
