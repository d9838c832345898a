// features and results
function automatic bit [11:0] float_code(bit [22:0] value);
  int lead;
  if (value < 23'd512) return 12'(value);
  lead = 22;
  while (value[lead] == 1'b0) lead--;
  return {4'(lead - 7), 8'(value >> (lead - 8))};
endfunction

function automatic bit [7:0] em_fraction(bit [19:0] g, bit [19:0] f3);
  longint unsigned ratio;
  if (g == 0) return 8'd0;
  ratio = (64'(f3) * 256) / 64'(g);
  return ratio > 255 ? 8'd255 : 8'(ratio);
endfunction

function automatic wv_bdt_features_t candidate_features(int position, bit [59:0] payload,
                                                        bit [22:0] region_et, bit [22:0] em_et,
                                                        bit [25:0] ht);
  wv_bdt_features_t x;
  bit [11:0] region_code = float_code(region_et);
  bit [11:0] ht_code = float_code(23'(ht >> 3));
  if (position < JETS) begin
    x[0] = float_code(23'(payload[20:0]));
    x[1] = 12'(payload[28:25]);
    x[2] = 12'(payload[24:21]);
    x[3] = 12'(payload[29]);
    x[4] = 12'(position);
    x[5] = region_code;
    x[6] = float_code(em_et);
    x[7] = ht_code;
  end else begin
    x[0] = float_code(23'(payload[19:0]));
    x[1] = float_code(23'(payload[39:20]));
    x[2] = 12'(em_fraction(payload[19:0], payload[39:20]));
    x[3] = 12'(payload[49]);
    x[4] = 12'(payload[48]);
    x[5] = 12'(payload[47:44]);
    x[6] = region_code;
    x[7] = ht_code;
  end
  return x;
endfunction

function automatic bit candidate_valid(int position, bit [59:0] payload);
  return position < JETS ? payload[30] : payload[50];
endfunction

function automatic int signed_value(bit [31:0] value, int width);
  bit [31:0] sign = 32'h1 << (width - 1);
  bit [31:0] field = value & ((sign << 1) - 1);
  return int'((field ^ sign) - sign);
endfunction

function automatic bit [8:0] result_of(int score, bit [17:0] pass_thr, bit [3:0] shift);
  int shifted = score >>> shift;
  bit pass = score >= signed_value(32'(pass_thr), 18);
  if (shifted > 127) shifted = 127;
  if (shifted < -128) shifted = -128;
  return {pass, 8'(shifted)};
endfunction
