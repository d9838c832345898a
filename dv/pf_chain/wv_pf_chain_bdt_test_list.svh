`include "wv_pf_chain_test_classifier_error.svh"
