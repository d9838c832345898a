rtl/wv_bdt_pkg.sv
-f rtl/wv_bdt_units.f
+incdir+dv/env
+incdir+dv/bdt/env
+incdir+dv/chain
dv/checkers/wv_top_port_checker.sv
dv/checkers/wv_latency_checker.sv
dv/checkers/wv_bdt_frame_rx_checker.sv
dv/checkers/wv_bdt_features_checker.sv
dv/checkers/wv_bdt_engine_checker.sv
dv/checkers/wv_bdt_score_checker.sv
dv/checkers/wv_bdt_model_store_checker.sv
dv/checkers/wv_bdt_ctrl_checker.sv
dv/checkers/wv_bdt_framer_checker.sv
dv/checkers/wv_bdt_top_checker.sv
dv/env/wv_dv_if.sv
dv/env/wv_dv_pkg.sv
dv/bdt/env/wv_bdt_dv_if.sv
dv/bdt/env/wv_bdt_dv_pkg.sv
dv/chain/wv_chain_pkg.sv
dv/chain/wv_chain_dut.sv
dv/chain/wv_chain_tb.sv
