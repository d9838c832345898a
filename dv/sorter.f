dv/checkers/wv_sorter_checker.sv
dv/unit/sorter/wv_sorter_tb_pkg.sv
dv/unit/sorter/wv_sorter_tb.sv
