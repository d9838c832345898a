+incdir+dv/bdt/env
+incdir+dv/bdt/tests
dv/checkers/wv_bdt_frame_rx_checker.sv
dv/checkers/wv_bdt_features_checker.sv
dv/checkers/wv_bdt_engine_checker.sv
dv/checkers/wv_bdt_score_checker.sv
dv/checkers/wv_bdt_model_store_checker.sv
dv/checkers/wv_bdt_ctrl_checker.sv
dv/checkers/wv_bdt_framer_checker.sv
dv/checkers/wv_bdt_top_checker.sv
dv/bdt/env/wv_bdt_dv_if.sv
dv/bdt/env/wv_bdt_dv_pkg.sv
dv/bdt/tb/wv_bdt_tb.sv
dv/checkers/wv_cover_bdt_frame_rx.sv
dv/checkers/wv_cover_bdt_features.sv
dv/checkers/wv_cover_bdt_engine.sv
dv/checkers/wv_cover_bdt_score.sv
dv/checkers/wv_cover_bdt_model_store.sv
dv/checkers/wv_cover_bdt_ctrl.sv
dv/checkers/wv_cover_bdt_counters.sv
dv/checkers/wv_cover_bdt_framer.sv
dv/checkers/wv_cover_bdt_top.sv
dv/checkers/wv_bdt_formal_props_checker.sv
