// raw S and C of the 256 towers of one tick, [row][column]
class wv_towers;
  bit [14:0] s[ROWS][COLS];
  bit [14:0] c[ROWS][COLS];

  function void clear();
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) begin
        s[r][col] = '0;
        c[r][col] = '0;
      end
    end
  endfunction

  function void set(int row, int col, int s_raw, int c_raw);
    s[row][col] = 15'(s_raw);
    c[row][col] = 15'(c_raw);
  endfunction

  // every tower drawn from [low, high] for S and C
  function void fill_random(wv_random rng, int low, int high);
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) begin
        s[r][col] = 15'(rng.range(low, high));
        c[r][col] = 15'(rng.range(low, high));
      end
    end
  endfunction

  // mostly quiet towers with a few deposits, some of them saturated
  function void fill_sparse(wv_random rng, int quiet, int deposits, int high);
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 0; col < COLS; col++) begin
        s[r][col] = 15'(rng.range(0, quiet));
        c[r][col] = 15'(rng.range(0, quiet));
      end
    end
    for (int i = 0; i < deposits; i++) begin
      int r = rng.range(0, ROWS - 1);
      int col = rng.range(0, COLS - 1);
      s[r][col] = 15'(rng.range(0, high));
      c[r][col] = 15'(rng.range(0, high));
      if (rng.chance(3)) s[r][col] = 15'(RAW_MAX);
      if (rng.chance(3)) c[r][col] = 15'(RAW_MAX);
    end
  endfunction

  function wv_towers copy();
    wv_towers other = new();
    other.s = s;
    other.c = c;
    return other;
  endfunction
endclass

// the frame that input lane k sends for one tick
function automatic wv_frame lane_frame(int lane, wv_towers towers, bit [15:0] tick,
                                       bit [11:0] flags);
  wv_frame frame = new();
  for (int r = 0; r < ROWS; r++) begin
    frame.data[r] = {
      4'(r), towers.c[r][2*lane+1], towers.s[r][2*lane+1], towers.c[r][2*lane], towers.s[r][2*lane]
    };
  end
  foreach (frame.sideband[w]) frame.sideband[w] = '0;
  frame.set_tick(tick);
  frame.set_lane_id(4'(lane));
  frame.set_flags(flags);
  frame.seal();
  return frame;
endfunction
