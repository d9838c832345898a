+incdir+dv/env
+incdir+dv/tests
rtl/wv_pkg.sv
rtl/wv_crc_pkg.sv
dv/checkers/wv_top_port_checker.sv
dv/env/wv_dv_if.sv
dv/env/wv_dv_pkg.sv
dv/checkers/wv_top_known_checker.sv
dv/tb/wv_tb.sv
