dv/checkers/wv_tower_solver_checker.sv
dv/unit/solver/wv_solver_tb.sv
