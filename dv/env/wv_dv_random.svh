// splitmix64, identical under every simulator for one seed
class wv_random;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed;
  endfunction

  function bit [63:0] next64();
    bit [63:0] z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function int unsigned below(int unsigned limit);
    if (limit == 0) return 0;
    return int'(next64() % 64'(limit));
  endfunction

  function int range(int low, int high);
    return low + int'(below($unsigned(high - low + 1)));
  endfunction

  function bit chance(int percent);
    return below(100) < percent;
  endfunction
endclass
