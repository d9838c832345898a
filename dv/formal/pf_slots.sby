# Unbounded by k-induction at depth 20 for a track wait of 0 and 28 for a wait of 8, which
# reaches back from a pass start past word 0 of its calo frame. The CRC and lane-ID matches of
# both receivers are cut and free in every cycle, so any frame without a framing error can
# have any outcome. Payload, sideband and the APB stay free. One word of one track slot,
# chosen freely and fixed for the run, stands for every word. Logic outside the cone of the
# properties is removed before the solver sees it.
[tasks]
prove_w0 w0 prove
prove_w8 w8 prove
cover w8

[options]
prove: mode prove
prove_w0: depth 20
prove_w8: depth 28
cover: mode cover
cover: depth 55

[engines]
smtbmc yices

[script]
w0: read_slang --top wv_pf_top -G TRACK_WAIT=0 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_pf_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_pf_calo_slots.sv wv_pf_track_slots.sv wv_pf_pass_reader.sv wv_pf_front.sv wv_pf_inverse_table.sv wv_pf_assoc.sv wv_pf_pair_unit.sv wv_pf_link.sv wv_pf_pass_core.sv wv_pf_float_code.sv wv_pf_finalizer.sv wv_pf_framer.sv wv_pf_counters.sv wv_pf_ctrl.sv wv_pf_top.sv wv_pf_lane_formal.sv wv_pf_slots_formal.sv
w8: read_slang --top wv_pf_top -G TRACK_WAIT=8 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_pf_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_pf_calo_slots.sv wv_pf_track_slots.sv wv_pf_pass_reader.sv wv_pf_front.sv wv_pf_inverse_table.sv wv_pf_assoc.sv wv_pf_pair_unit.sv wv_pf_link.sv wv_pf_pass_core.sv wv_pf_float_code.sv wv_pf_finalizer.sv wv_pf_framer.sv wv_pf_counters.sv wv_pf_ctrl.sv wv_pf_top.sv wv_pf_lane_formal.sv wv_pf_slots_formal.sv
hierarchy -top wv_pf_top
proc
cutpoint w:u_calo_rx.crc_match_x1 w:u_calo_rx.lane_id_match_x1 w:u_track_rx.crc_match_x1 w:u_track_rx.lane_id_match_x1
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
dv/formal/wv_pf_slots_formal.sv
