+incdir+dv/pf/env
+incdir+dv/pf/tests
dv/checkers/wv_pf_ctrl_checker.sv
dv/checkers/wv_pf_finalizer_checker.sv
dv/checkers/wv_pf_framer_checker.sv
dv/checkers/wv_pf_front_checker.sv
dv/checkers/wv_pf_link_checker.sv
dv/checkers/wv_pf_pair_unit_checker.sv
dv/checkers/wv_pf_pass_core_checker.sv
dv/checkers/wv_pf_track_slots_checker.sv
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
dv/pf/env/wv_pf_dv_if.sv
dv/pf/env/wv_pf_dv_pkg.sv
dv/checkers/wv_pf_formal_props_checker.sv
dv/pf/tb/wv_pf_tb.sv
