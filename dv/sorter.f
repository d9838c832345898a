dv/checkers/wv_sorter_checker.sv
dv/checkers/wv_cover_sorter.sv
dv/unit/sorter/wv_sorter_tb_pkg.sv
dv/unit/sorter/wv_sorter_tb.sv
