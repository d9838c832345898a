// xorshift-multiply generator, so that both simulators draw the same sequence for one seed
class wv_pf_random;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h2545_F491_4F6C_DD1D;
    void'(next64());
  endfunction

  function bit [63:0] next64();
    bit [63:0] z;
    state += 64'h9E37_79B9_7F4A_7C15;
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
    if (high <= low) return low;
    return low + int'(below($unsigned(high - low + 1)));
  endfunction

  function bit chance(int percent);
    return below(100) < percent;
  endfunction

  // a value of up to the given width with its leading one equally likely at every position
  function bit [31:0] magnitude(int width);
    int length = int'(below(width + 1));
    bit [31:0] value;
    if (length == 0) return 0;
    value = 32'(next64()) & ((32'h1 << (length - 1)) - 1);
    return value | (32'h1 << (length - 1));
  endfunction

  function bit [31:0] bits(int width);
    if (width >= 32) return 32'(next64());
    return 32'(next64()) & ((32'h1 << width) - 1);
  endfunction
endclass
