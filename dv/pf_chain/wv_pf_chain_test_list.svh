`include "wv_pf_chain_test_events.svh"
`include "wv_pf_chain_test_puppi_off.svh"
