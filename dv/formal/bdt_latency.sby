[tasks]
prove_small small prove
prove_deep deep prove
cover small

[options]
prove: mode prove
cover: mode cover
cover: depth 50

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
small: read_slang --top wv_bdt_top -G NUM_TREES=1 -G TREE_DEPTH=1 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_bdt_float_code.sv wv_bdt_em_divider.sv wv_bdt_features.sv wv_bdt_tree_slot.sv wv_bdt_engine.sv wv_bdt_score.sv wv_bdt_model_store.sv wv_bdt_counters.sv wv_bdt_ctrl.sv wv_bdt_framer.sv wv_bdt_top.sv wv_bdt_slots_formal.sv wv_bdt_latency_formal.sv
deep: read_slang --top wv_bdt_top -G NUM_TREES=2 -G TREE_DEPTH=7 wv_pkg.sv wv_crc_pkg.sv wv_bdt_pkg.sv wv_reset_sync.sv wv_bdt_frame_rx.sv wv_bdt_float_code.sv wv_bdt_em_divider.sv wv_bdt_features.sv wv_bdt_tree_slot.sv wv_bdt_engine.sv wv_bdt_score.sv wv_bdt_model_store.sv wv_bdt_counters.sv wv_bdt_ctrl.sv wv_bdt_framer.sv wv_bdt_top.sv wv_bdt_slots_formal.sv wv_bdt_latency_formal.sv
prep -top wv_bdt_top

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
dv/formal/wv_bdt_latency_formal.sv
