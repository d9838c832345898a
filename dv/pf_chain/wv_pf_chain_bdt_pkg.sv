package wv_pf_chain_bdt_pkg;
  import wv_dv_pkg::*;
  import wv_pf_chain_pkg::*;

  // classifier constants, from its interface specification
  localparam int BDT_LATENCY = 11;
  localparam int UNCONFIGURED_FLAG = 6;

  // word 15 on the classifier's rx lane to word 15 on its tx lane
  localparam int BDT_DELAY = BDT_LATENCY + WORDS - 1;

  `include "wv_pf_chain_bdt_link.svh"
  `include "wv_pf_chain_bdt_side.svh"
  `include "wv_pf_chain_bdt_test.svh"

endpackage
