// check bookkeeping, also counted by the bound checkers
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
