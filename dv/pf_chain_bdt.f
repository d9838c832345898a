rtl/wv_ram_sp.sv
rtl/wv_deskew_fifo.sv
rtl/wv_lane_rx.sv
rtl/wv_align_startup.sv
rtl/wv_tick_vote.sv
rtl/wv_aligner.sv
rtl/wv_link_rx.sv
rtl/wv_coef_bank.sv
rtl/wv_solver_column.sv
rtl/wv_verdict_hold.sv
rtl/wv_tower_solver.sv
rtl/wv_window_engine.sv
rtl/wv_local_max.sv
rtl/wv_cand_builder.sv
rtl/wv_sorter.sv
rtl/wv_framer.sv
rtl/wv_counters.sv
rtl/wv_ctrl.sv
rtl/wv_spy.sv
rtl/wv_top.sv
rtl/wv_bdt_float_code.sv
rtl/wv_bdt_em_divider.sv
rtl/wv_bdt_features.sv
rtl/wv_bdt_tree_slot.sv
rtl/wv_bdt_engine.sv
rtl/wv_bdt_score.sv
rtl/wv_bdt_model_store.sv
rtl/wv_bdt_counters.sv
rtl/wv_bdt_ctrl.sv
rtl/wv_bdt_framer.sv
rtl/wv_bdt_top.sv
+incdir+dv/env
+incdir+dv/bdt/env
+incdir+dv/chain
+incdir+dv/pf/env
+incdir+dv/pf_chain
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
dv/checkers/wv_pf_ctrl_checker.sv
dv/checkers/wv_pf_finalizer_checker.sv
dv/checkers/wv_pf_framer_checker.sv
dv/checkers/wv_pf_front_checker.sv
dv/checkers/wv_pf_link_checker.sv
dv/checkers/wv_pf_pair_unit_checker.sv
dv/checkers/wv_pf_pass_core_checker.sv
dv/checkers/wv_pf_track_slots_checker.sv
dv/env/wv_dv_if.sv
dv/env/wv_dv_pkg.sv
dv/bdt/env/wv_bdt_dv_if.sv
dv/bdt/env/wv_bdt_dv_pkg.sv
dv/chain/wv_chain_pkg.sv
dv/pf/env/wv_pf_dv_if.sv
dv/pf/env/wv_pf_dv_pkg.sv
dv/pf_chain/wv_pf_chain_pkg.sv
dv/pf_chain/wv_pf_chain_bdt_pkg.sv
dv/pf_chain/wv_pf_chain_bdt_tb.sv
