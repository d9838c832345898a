+incdir+dv/bdt/env
+incdir+dv/bdt/tests
dv/checkers/wv_bdt_top_checker.sv
dv/bdt/env/wv_bdt_dv_if.sv
dv/bdt/env/wv_bdt_dv_pkg.sv
dv/checkers/wv_bdt_top_known_checker.sv
dv/bdt/tb/wv_bdt_tb.sv
