# Unbounded by ABC PDR at track waits of 0, 8 and 15. Besides the output timing, the start
# pulse, the charged candidates and the neutral candidates that reach the framer are checked
# against the schedule of their calo frame, which is what the framer's hold proof assumes.
# Payload and sideband on both lanes, the track lane and the APB stay free. Logic outside the
# cone of the properties, the whole datapath included, is removed before the solver sees it.
[tasks]
prove_w0 w0 prove
prove_w8 w8 prove
prove_w15 w15 prove
cover w0

[options]
prove: mode prove
cover: mode cover
cover: depth 75

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
w0: read_slang --top wv_pf_top -G TRACK_WAIT=0 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_pf_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_pf_calo_slots.sv wv_pf_track_slots.sv wv_pf_pass_reader.sv wv_pf_front.sv wv_pf_inverse_table.sv wv_pf_assoc.sv wv_pf_pair_unit.sv wv_pf_link.sv wv_pf_pass_core.sv wv_pf_float_code.sv wv_pf_finalizer.sv wv_pf_framer.sv wv_pf_counters.sv wv_pf_ctrl.sv wv_pf_top.sv wv_pf_lane_formal.sv wv_pf_latency_formal.sv
w8: read_slang --top wv_pf_top -G TRACK_WAIT=8 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_pf_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_pf_calo_slots.sv wv_pf_track_slots.sv wv_pf_pass_reader.sv wv_pf_front.sv wv_pf_inverse_table.sv wv_pf_assoc.sv wv_pf_pair_unit.sv wv_pf_link.sv wv_pf_pass_core.sv wv_pf_float_code.sv wv_pf_finalizer.sv wv_pf_framer.sv wv_pf_counters.sv wv_pf_ctrl.sv wv_pf_top.sv wv_pf_lane_formal.sv wv_pf_latency_formal.sv
w15: read_slang --top wv_pf_top -G TRACK_WAIT=15 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_pf_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_pf_calo_slots.sv wv_pf_track_slots.sv wv_pf_pass_reader.sv wv_pf_front.sv wv_pf_inverse_table.sv wv_pf_assoc.sv wv_pf_pair_unit.sv wv_pf_link.sv wv_pf_pass_core.sv wv_pf_float_code.sv wv_pf_finalizer.sv wv_pf_framer.sv wv_pf_counters.sv wv_pf_ctrl.sv wv_pf_top.sv wv_pf_lane_formal.sv wv_pf_latency_formal.sv
hierarchy -top wv_pf_top
proc
prep -top wv_pf_top
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean

[files]
rtl/wv_pkg.sv
rtl/wv_crc_pkg.sv
rtl/wv_bdt_pkg.sv
rtl/wv_pf_pkg.sv
rtl/wv_reset_sync.sv
rtl/wv_bdt_frame_rx.sv
rtl/wv_pf_calo_slots.sv
rtl/wv_pf_track_slots.sv
rtl/wv_pf_pass_reader.sv
rtl/wv_pf_front.sv
rtl/wv_pf_inverse_table.sv
rtl/wv_pf_assoc.sv
rtl/wv_pf_pair_unit.sv
rtl/wv_pf_link.sv
rtl/wv_pf_pass_core.sv
rtl/wv_pf_float_code.sv
rtl/wv_pf_finalizer.sv
rtl/wv_pf_framer.sv
rtl/wv_pf_counters.sv
rtl/wv_pf_ctrl.sv
rtl/wv_pf_top.sv
dv/formal/wv_pf_lane_formal.sv
dv/formal/wv_pf_latency_formal.sv
