// lane framing CRC
function automatic bit [31:0] crc_update(bit [31:0] crc, bit [67:0] block);
  for (int i = 67; i >= 0; i--) begin
    bit feedback = crc[31] ^ block[i];
    crc = {crc[30:0], 1'b0};
    if (feedback) crc = crc ^ CRC_POLYNOMIAL;
  end
  return crc;
endfunction

// the same engine on bytes must give the published check value 0x0376E6E7 for "123456789"
function automatic bit crc_self_test();
  string text = "123456789";
  bit [31:0] crc = CRC_START;
  for (int i = 0; i < text.len(); i++) begin
    bit [7:0] symbol = text.getc(i);
    for (int b = 7; b >= 0; b--) begin
      bit feedback = crc[31] ^ symbol[b];
      crc = {crc[30:0], 1'b0};
      if (feedback) crc = crc ^ CRC_POLYNOMIAL;
    end
  end
  return crc == 32'h0376_E6E7;
endfunction

// one lane frame, input or output
class wv_bdt_frame;
  bit [63:0] data[WORDS];
  bit [3:0] sideband[WORDS];

  function bit [31:0] compute_crc();
    bit [31:0] crc = CRC_START;
    for (int w = 0; w < WORDS; w++) crc = crc_update(crc, {data[w], (w < 8) ? sideband[w] : 4'h0});
    return crc;
  endfunction

  function bit [31:0] crc_field();
    bit [31:0] value;
    for (int i = 0; i < 8; i++) value[31-4*i-:4] = sideband[8+i];
    return value;
  endfunction

  function void seal();
    bit [31:0] crc = compute_crc();
    for (int i = 0; i < 8; i++) sideband[8+i] = crc[31-4*i-:4];
  endfunction

  function bit crc_ok();
    return crc_field() == compute_crc();
  endfunction

  function void set_index(int w);
    data[w][63:60] = 4'(w);
  endfunction

  function void set_tick(bit [15:0] value);
    for (int i = 0; i < 4; i++) sideband[i] = value[15-4*i-:4];
  endfunction

  function void set_flags(bit [11:0] value);
    for (int i = 0; i < 3; i++) sideband[5+i] = value[11-4*i-:4];
  endfunction

  function bit [11:0] flags();
    return {sideband[5], sideband[6], sideband[7]};
  endfunction

  function bit [59:0] payload(int w);
    return data[w][59:0];
  endfunction

  function void set_payload(int w, bit [59:0] value);
    data[w][59:0] = value;
  endfunction

  // region E_T, electromagnetic E_T and H_T in summary fields 0 to 2
  function void set_sums(bit [22:0] region_et, bit [22:0] em_et, bit [25:0] ht);
    data[0][54:32] = region_et;
    data[1][54:32] = em_et;
    data[2][57:32] = ht;
  endfunction

  function bit [8:0] result(int position);
    if (position >= JETS) return data[position][59:51];
    return position[0] ? data[4+position/2][49:41] : data[4+position/2][40:32];
  endfunction

  function wv_bdt_frame copy();
    wv_bdt_frame other = new();
    other.data = data;
    other.sideband = sideband;
    return other;
  endfunction
endclass
