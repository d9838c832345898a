// check bookkeeping
int unsigned check_count;
int unsigned error_count;

function automatic void check(bit ok, string what);
  check_count++;
  if (!ok) begin
    error_count++;
    $error("%s", what);
  end
endfunction

function automatic void note(string what);
  $display("[%0t] %s", $time, what);
endfunction

function automatic string pick(bit condition, string chosen, string other);
  if (condition) return chosen;
  return other;
endfunction

function automatic string lane_name(int lane);
  if (lane == CALO) return "calo";
  return "track";
endfunction
