+incdir+dv/env
+incdir+dv/tests
dv/checkers/wv_link_rx_checker.sv
dv/checkers/wv_link_rx_port_checker.sv
dv/checkers/wv_cover_link_rx.sv
dv/checkers/wv_cover_aligner.sv
dv/checkers/wv_deskew_fifo_checker.sv
dv/checkers/wv_latency_checker.sv
dv/checkers/wv_tower_solver_checker.sv
dv/checkers/wv_cover_tower_solver.sv
dv/checkers/wv_cover_verdict_hold.sv
dv/checkers/wv_cover_solver_column.sv
dv/checkers/wv_sorter_checker.sv
dv/checkers/wv_cover_sorter.sv
dv/checkers/wv_framer_checker.sv
dv/checkers/wv_ctrl_checker.sv
dv/checkers/wv_top_port_checker.sv
dv/checkers/wv_cover_local_max.sv
dv/checkers/wv_cover_ctrl.sv
dv/checkers/wv_cover_counters.sv
dv/checkers/wv_cover_top.sv
dv/env/wv_dv_if.sv
dv/env/wv_dv_pkg.sv
dv/tb/wv_tb.sv
