# Unbounded by k-induction: the model checks at depth 12 and the epoch checks at depth 40, which
# reaches from an output word back to the first slot of its frame. The model checks follow one
# register of the model, chosen freely, since every register is copied whole. The framer's crc,
# results, held payload, lane id and error bit are cut and free in every cycle, so an
# unconfigured frame must carry zero results whatever the score unit sends. Logic outside the
# cone of the properties is removed before the solver sees it.
[tasks]
models_small models
models_wide models
epochs_small epochs
epochs_wide epochs
cover

[options]
models: mode prove
models: depth 12
epochs: mode prove
epochs: depth 40
cover: mode cover
cover: depth 45

[engines]
smtbmc yices

[script]
models_small: read_slang --top wv_bdt_top -G NUM_TREES=1 -G TREE_DEPTH=1 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_bdt_float_code.sv wv_bdt_em_divider.sv wv_bdt_features.sv wv_bdt_tree_slot.sv wv_bdt_engine.sv wv_bdt_score.sv wv_bdt_model_store.sv wv_bdt_counters.sv wv_bdt_ctrl.sv wv_bdt_framer.sv wv_bdt_top.sv wv_bdt_slots_formal.sv wv_bdt_ctrl_formal.sv wv_bdt_commits_formal.sv wv_bdt_commit_formal.sv
models_wide: read_slang --top wv_bdt_top -G NUM_TREES=2 -G TREE_DEPTH=2 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_bdt_float_code.sv wv_bdt_em_divider.sv wv_bdt_features.sv wv_bdt_tree_slot.sv wv_bdt_engine.sv wv_bdt_score.sv wv_bdt_model_store.sv wv_bdt_counters.sv wv_bdt_ctrl.sv wv_bdt_framer.sv wv_bdt_top.sv wv_bdt_slots_formal.sv wv_bdt_ctrl_formal.sv wv_bdt_commits_formal.sv wv_bdt_commit_formal.sv
epochs_small: read_slang --top wv_bdt_top -G NUM_TREES=1 -G TREE_DEPTH=1 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_bdt_float_code.sv wv_bdt_em_divider.sv wv_bdt_features.sv wv_bdt_tree_slot.sv wv_bdt_engine.sv wv_bdt_score.sv wv_bdt_model_store.sv wv_bdt_counters.sv wv_bdt_ctrl.sv wv_bdt_framer.sv wv_bdt_top.sv wv_bdt_slots_formal.sv wv_bdt_ctrl_formal.sv wv_bdt_commits_formal.sv wv_bdt_epoch_formal.sv
epochs_wide: read_slang --top wv_bdt_top -G NUM_TREES=2 -G TREE_DEPTH=2 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_bdt_float_code.sv wv_bdt_em_divider.sv wv_bdt_features.sv wv_bdt_tree_slot.sv wv_bdt_engine.sv wv_bdt_score.sv wv_bdt_model_store.sv wv_bdt_counters.sv wv_bdt_ctrl.sv wv_bdt_framer.sv wv_bdt_top.sv wv_bdt_slots_formal.sv wv_bdt_ctrl_formal.sv wv_bdt_commits_formal.sv wv_bdt_epoch_formal.sv
cover: read_slang --top wv_bdt_top -G NUM_TREES=1 -G TREE_DEPTH=1 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_bdt_float_code.sv wv_bdt_em_divider.sv wv_bdt_features.sv wv_bdt_tree_slot.sv wv_bdt_engine.sv wv_bdt_score.sv wv_bdt_model_store.sv wv_bdt_counters.sv wv_bdt_ctrl.sv wv_bdt_framer.sv wv_bdt_top.sv wv_bdt_slots_formal.sv wv_bdt_ctrl_formal.sv wv_bdt_commits_formal.sv wv_bdt_commit_formal.sv wv_bdt_epoch_formal.sv
hierarchy -top wv_bdt_top
proc
cutpoint w:u_framer.crc_next_x17 w:u_framer.jet_result_x17 w:u_framer.eg_result_x17 w:u_framer.raw_hold w:u_framer.head_top_x17 w:u_framer.head_tick_x17 w:u_framer.flags_forward_x17 w:u_framer.lane_id_x17 w:u_framer.error_x17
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
dv/formal/wv_bdt_ctrl_formal.sv
dv/formal/wv_bdt_commits_formal.sv
dv/formal/wv_bdt_commit_formal.sv
dv/formal/wv_bdt_epoch_formal.sv
