// receiver
rtl/wv_bdt_frame_rx.sv

// features
rtl/wv_bdt_float_code.sv
rtl/wv_bdt_em_divider.sv
rtl/wv_bdt_features.sv

// trees and scores
rtl/wv_bdt_tree_slot.sv
rtl/wv_bdt_engine.sv
rtl/wv_bdt_score.sv

// model and control
rtl/wv_bdt_model_store.sv
rtl/wv_bdt_counters.sv
rtl/wv_bdt_ctrl.sv

// output
rtl/wv_bdt_framer.sv

rtl/wv_bdt_top.sv
