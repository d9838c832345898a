dv/checkers/wv_tower_solver_checker.sv
dv/checkers/wv_cover_tower_solver.sv
dv/checkers/wv_cover_verdict_hold.sv
dv/checkers/wv_cover_solver_column.sv
dv/unit/solver/wv_solver_tb.sv
