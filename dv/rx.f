+incdir+dv/unit/rx
dv/checkers/wv_link_rx_checker.sv
dv/checkers/wv_link_rx_port_checker.sv
dv/checkers/wv_cover_link_rx.sv
dv/checkers/wv_cover_aligner.sv
dv/checkers/wv_deskew_fifo_checker.sv
dv/unit/rx/wv_rx_tb_pkg.sv
dv/unit/rx/wv_rx_tb.sv
