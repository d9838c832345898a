+incdir+dv/unit/pf_core
dv/unit/pf_core/wv_pf_core_tb_pkg.sv
dv/unit/pf_core/wv_pf_core_tb.sv
dv/checkers/wv_pf_pass_core_checker.sv
dv/checkers/wv_pf_pair_unit_checker.sv
dv/checkers/wv_pf_link_checker.sv
dv/checkers/wv_cover_pf_link.sv
dv/checkers/wv_cover_pf_pass_core.sv
