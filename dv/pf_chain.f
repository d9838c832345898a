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
+incdir+dv/env
+incdir+dv/chain
+incdir+dv/pf/env
+incdir+dv/pf_chain
dv/checkers/wv_top_port_checker.sv
dv/checkers/wv_latency_checker.sv
dv/checkers/wv_pf_ctrl_checker.sv
dv/checkers/wv_pf_finalizer_checker.sv
dv/checkers/wv_pf_front_checker.sv
dv/checkers/wv_cover_pf_calo_slots.sv
dv/checkers/wv_cover_pf_counters.sv
dv/checkers/wv_cover_pf_ctrl.sv
dv/checkers/wv_cover_pf_finalizer.sv
dv/checkers/wv_cover_pf_framer.sv
dv/checkers/wv_cover_pf_front.sv
dv/checkers/wv_cover_pf_link.sv
dv/checkers/wv_cover_pf_pass_core.sv
dv/checkers/wv_cover_pf_pass_reader.sv
dv/checkers/wv_cover_pf_top.sv
dv/checkers/wv_cover_pf_track_slots.sv
dv/env/wv_dv_if.sv
dv/env/wv_dv_pkg.sv
dv/pf/env/wv_pf_dv_if.sv
dv/pf/env/wv_pf_dv_pkg.sv
dv/pf_chain/wv_pf_chain_pkg.sv
dv/pf_chain/wv_pf_chain_tb.sv
