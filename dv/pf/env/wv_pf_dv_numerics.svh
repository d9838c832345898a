// calo objects, tracks and candidates as plain values
typedef struct {
  bit valid;
  int unsigned energy;
  int row;
  int column;
  int eta;
  int phi;
} wv_pf_object_t;

typedef struct {
  bit valid;
  int unsigned pt;
  int eta;
  int phi;
  int z0;
  int quality;
  bit charge;
} wv_pf_track_t;

function automatic wv_pf_object_t decode_object(int i, bit [59:0] payload, bit calo_error);
  wv_pf_object_t object;
  if (i < JETS) begin
    object.energy = payload[20:0];
    object.row = payload[24:21];
    object.column = payload[28:25];
    object.valid = payload[30];
  end else begin
    object.energy = payload[19:0];
    object.row = payload[43:40];
    object.column = payload[47:44];
    object.valid = payload[50];
  end
  if (calo_error) object.valid = 0;
  object.eta = 4 * object.column + 2;
  object.phi = 4 * object.row + 2;
  return object;
endfunction

function automatic int signed10(bit [9:0] value);
  return value[9] ? int'(value) - 1024 : int'(value);
endfunction

function automatic wv_pf_track_t decode_track(bit [59:0] payload);
  wv_pf_track_t track;
  track.pt = payload[15:0];
  track.eta = payload[21:16];
  track.phi = payload[27:22];
  track.z0 = signed10(payload[37:28]);
  track.quality = payload[40:38];
  track.charge = payload[41];
  track.valid = payload[42];
  return track;
endfunction

function automatic bit [59:0] encode_track(wv_pf_track_t track);
  bit [59:0] payload = '0;
  payload[15:0] = 16'(track.pt);
  payload[21:16] = 6'(track.eta);
  payload[27:22] = 6'(track.phi);
  payload[37:28] = 10'(track.z0);
  payload[40:38] = 3'(track.quality);
  payload[41] = track.charge;
  payload[42] = track.valid;
  return payload;
endfunction

function automatic int delta_r2(int eta_a, int phi_a, int eta_b, int phi_b);
  return (eta_a - eta_b) * (eta_a - eta_b) + (phi_a - phi_b) * (phi_a - phi_b);
endfunction

function automatic int leading_one(longint unsigned value);
  int position = -1;
  for (int b = 0; b < 64; b++) if (value[b]) position = b;
  return position;
endfunction

// INV(m) = round(2^15 / (m + 0.5)) = round(2^16 / (2m + 1)), never halfway
function automatic int unsigned inverse(int m);
  longint unsigned divisor = 64'(2 * m + 1);
  return int'((64'd2 * 65536 + divisor) / (64'd2 * divisor));
endfunction

// one term of the PUPPI sum in units of 2^-10, with two guard bits below those of alpha
function automatic longint unsigned puppi_term(int unsigned pt, int d);
  int e = leading_one(64'(d));
  longint unsigned p = pt > 1023 ? 1023 : pt;
  int m = int'((longint'(d) << 7) >> e);
  return (p * p * inverse(m) * 4) >> e;
endfunction

function automatic int unsigned alpha_code(longint unsigned alpha);
  int q;
  if (alpha < 8) return int'(alpha);
  q = leading_one(alpha);
  return 8 * (q - 2) + int'((alpha >> (q - 3)) % 8);
endfunction

function automatic int unsigned puppi_weight(bit enabled, int unsigned code, int unsigned zero,
                                             int unsigned slope);
  longint unsigned weight;
  if (!enabled) return 256;
  if (code <= zero) return 0;
  weight = (64'(code - zero) * slope) / 16;
  return weight > 256 ? 256 : int'(weight);
endfunction

function automatic bit [29:0] candidate_bits(int unsigned pt, int eta, int phi, bit [2:0] kind,
                                             bit charge);
  return {charge, kind, 6'(phi), 6'(eta), pt > 16383 ? 14'h3FFF : 14'(pt)};
endfunction
