// packages
rtl/wv_pkg.sv
rtl/wv_crc_pkg.sv

// wrappers
rtl/wv_reset_sync.sv
rtl/wv_ram_sp.sv

// receiver
rtl/wv_deskew_fifo.sv
rtl/wv_lane_rx.sv
rtl/wv_align_startup.sv
rtl/wv_tick_vote.sv
rtl/wv_aligner.sv
rtl/wv_link_rx.sv

// solver
rtl/wv_coef_bank.sv
rtl/wv_solver_column.sv
rtl/wv_verdict_hold.sv
rtl/wv_tower_solver.sv

// back end
rtl/wv_window_engine.sv
rtl/wv_local_max.sv
rtl/wv_cand_builder.sv
rtl/wv_sorter.sv
rtl/wv_framer.sv

// control
rtl/wv_counters.sv
rtl/wv_ctrl.sv
rtl/wv_spy.sv

rtl/wv_top.sv
