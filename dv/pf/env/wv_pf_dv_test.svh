// every test extends this class and fills in body()
virtual class wv_pf_test;
  string name;
  wv_pf_env env;
  // cycles the watchdog allows, 0 for the bench default
  longint max_cycles = 0;

  function new(string name);
    this.name = name;
  endfunction

  pure virtual task body();
endclass
