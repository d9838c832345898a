`include "wv_chain_test_showers.svh"
`include "wv_chain_test_reload.svh"
