[tasks]
default_prove full prove
stripped_prove reduced prove
default_cover full cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
full: read_slang --top wv_top -G EG_EN=1 -G SPY_EN=1 --blackboxed-module wv_link_rx --blackboxed-module wv_ctrl --blackboxed-module wv_spy wv_pkg.sv wv_crc_pkg.sv wv_reset_sync.sv wv_ram_sp.sv wv_deskew_fifo.sv wv_lane_rx.sv wv_align_startup.sv wv_tick_vote.sv wv_aligner.sv wv_link_rx.sv wv_coef_bank.sv wv_solver_column.sv wv_verdict_hold.sv wv_tower_solver.sv wv_window_engine.sv wv_local_max.sv wv_cand_builder.sv wv_sorter.sv wv_framer.sv wv_counters.sv wv_ctrl.sv wv_spy.sv wv_top.sv wv_back_end_formal.sv
reduced: read_slang --top wv_top -G EG_EN=0 -G SPY_EN=0 --blackboxed-module wv_link_rx --blackboxed-module wv_ctrl --blackboxed-module wv_spy wv_pkg.sv wv_crc_pkg.sv wv_reset_sync.sv wv_ram_sp.sv wv_deskew_fifo.sv wv_lane_rx.sv wv_align_startup.sv wv_tick_vote.sv wv_aligner.sv wv_link_rx.sv wv_coef_bank.sv wv_solver_column.sv wv_verdict_hold.sv wv_tower_solver.sv wv_window_engine.sv wv_local_max.sv wv_cand_builder.sv wv_sorter.sv wv_framer.sv wv_counters.sv wv_ctrl.sv wv_spy.sv wv_top.sv wv_back_end_formal.sv
hierarchy -top wv_top
proc
cutpoint -blackbox
select -list t:$dff r:WIDTH>=8 %i c:*u_back_end_formal.* %d
cutpoint t:$dff r:WIDTH>=8 %i c:*u_back_end_formal.* %d
flatten
prep -top wv_top

[files]
rtl/wv_pkg.sv
rtl/wv_crc_pkg.sv
rtl/wv_reset_sync.sv
rtl/wv_ram_sp.sv
rtl/wv_deskew_fifo.sv
rtl/wv_lane_rx.sv
rtl/wv_align_startup.sv
rtl/wv_tick_vote.sv
rtl/wv_aligner.sv
rtl/wv_link_rx.sv
rtl/wv_coef_bank.sv
rtl/wv_solver_column.sv
rtl/wv_verdict_hold.sv
rtl/wv_tower_solver.sv
rtl/wv_window_engine.sv
rtl/wv_local_max.sv
rtl/wv_cand_builder.sv
rtl/wv_sorter.sv
rtl/wv_framer.sv
rtl/wv_counters.sv
rtl/wv_ctrl.sv
rtl/wv_spy.sv
rtl/wv_top.sv
dv/formal/wv_back_end_formal.sv
