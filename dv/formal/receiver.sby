[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 80

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top wv_link_rx --blackboxed-module wv_lane_rx wv_pkg.sv wv_crc_pkg.sv wv_deskew_fifo.sv wv_lane_rx.sv wv_align_startup.sv wv_tick_vote.sv wv_aligner.sv wv_link_rx.sv wv_link_rx_formal.sv
proc
cutpoint -blackbox
cutpoint t:$dff r:WIDTH>=8 %i c:*u_link_rx_formal.* %d
prep -top wv_link_rx

[files]
rtl/wv_pkg.sv
rtl/wv_crc_pkg.sv
rtl/wv_deskew_fifo.sv
rtl/wv_lane_rx.sv
rtl/wv_align_startup.sv
rtl/wv_tick_vote.sv
rtl/wv_aligner.sv
rtl/wv_link_rx.sv
dv/formal/wv_link_rx_formal.sv
