+incdir+dv/env
+incdir+dv/tests
dv/checkers/wv_link_rx_checker.sv
dv/checkers/wv_link_rx_port_checker.sv
dv/checkers/wv_tower_solver_checker.sv
dv/checkers/wv_sorter_checker.sv
dv/checkers/wv_framer_checker.sv
dv/checkers/wv_ctrl_checker.sv
dv/checkers/wv_top_port_checker.sv
dv/env/wv_dv_if.sv
dv/env/wv_dv_pkg.sv
dv/unit/rx/wv_rx_tb_pkg.sv
dv/tb/wv_tb.sv
