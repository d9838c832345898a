# Unbounded by k-induction at depth 45, which reaches back from an output word past the first
# slot of its frame. The crc, the results, the epoch, the lane id and the error bit of the
# framer are cut and free in every cycle, since no forwarded bit depends on them. The payload
# and sideband on the rx pins stay free. Logic outside the cone of the properties is removed
# before the solver sees it.
[tasks]
prove_small small prove
prove_wide wide prove
cover small

[options]
prove: mode prove
prove: depth 45
cover: mode cover
cover: depth 50

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
small: read_slang --top wv_bdt_top -G NUM_TREES=1 -G TREE_DEPTH=1 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_bdt_float_code.sv wv_bdt_em_divider.sv wv_bdt_features.sv wv_bdt_tree_slot.sv wv_bdt_engine.sv wv_bdt_score.sv wv_bdt_model_store.sv wv_bdt_counters.sv wv_bdt_ctrl.sv wv_bdt_framer.sv wv_bdt_top.sv wv_bdt_slots_formal.sv wv_bdt_hold_formal.sv
wide: read_slang --top wv_bdt_top -G NUM_TREES=2 -G TREE_DEPTH=2 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_bdt_float_code.sv wv_bdt_em_divider.sv wv_bdt_features.sv wv_bdt_tree_slot.sv wv_bdt_engine.sv wv_bdt_score.sv wv_bdt_model_store.sv wv_bdt_counters.sv wv_bdt_ctrl.sv wv_bdt_framer.sv wv_bdt_top.sv wv_bdt_slots_formal.sv wv_bdt_hold_formal.sv
hierarchy -top wv_bdt_top
proc
cutpoint w:u_framer.crc_next_x17 w:u_framer.jet_result_x17 w:u_framer.eg_result_x17 w:u_framer.epoch_x17 w:u_framer.configured_x17 w:u_framer.lane_id_x17 w:u_framer.error_x17
prep -top wv_bdt_top
select -set cone t:$check %ci*
delete t:* @cone %d
opt_clean

[files]
rtl/wv_pkg.sv
rtl/wv_crc_pkg.sv
rtl/wv_bdt_pkg.sv
rtl/wv_reset_sync.sv
rtl/wv_bdt_frame_rx.sv
rtl/wv_bdt_float_code.sv
rtl/wv_bdt_em_divider.sv
rtl/wv_bdt_features.sv
rtl/wv_bdt_tree_slot.sv
rtl/wv_bdt_engine.sv
rtl/wv_bdt_score.sv
rtl/wv_bdt_model_store.sv
rtl/wv_bdt_counters.sv
rtl/wv_bdt_ctrl.sv
rtl/wv_bdt_framer.sv
rtl/wv_bdt_top.sv
dv/formal/wv_bdt_slots_formal.sv
dv/formal/wv_bdt_hold_formal.sv
