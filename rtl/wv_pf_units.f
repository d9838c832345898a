// calo slots, track slots and pass reader
rtl/wv_pf_calo_slots.sv
rtl/wv_pf_track_slots.sv
rtl/wv_pf_pass_reader.sv
rtl/wv_pf_front.sv

// association, pair units, link and accumulators
rtl/wv_pf_inverse_table.sv
rtl/wv_pf_assoc.sv
rtl/wv_pf_pair_unit.sv
rtl/wv_pf_link.sv
rtl/wv_pf_pass_core.sv

// neutrals and output
rtl/wv_pf_float_code.sv
rtl/wv_pf_finalizer.sv
rtl/wv_pf_framer.sv

// control
rtl/wv_pf_counters.sv
rtl/wv_pf_ctrl.sv

rtl/wv_pf_top.sv
