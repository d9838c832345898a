+incdir+dv/pf/env
+incdir+dv/pf/tests
dv/pf/env/wv_pf_dv_if.sv
dv/pf/env/wv_pf_dv_pkg.sv
dv/checkers/wv_pf_top_known_checker.sv
dv/pf/tb/wv_pf_tb.sv
