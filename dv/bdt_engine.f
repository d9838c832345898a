+incdir+dv/unit/bdt_engine
dv/unit/bdt_engine/wv_bdt_engine_tb_pkg.sv
dv/unit/bdt_engine/wv_bdt_engine_if.sv
dv/unit/bdt_engine/wv_bdt_engine_chain.sv
dv/unit/bdt_engine/wv_bdt_engine_agent.sv
dv/unit/bdt_engine/wv_bdt_engine_tb.sv
dv/checkers/wv_bdt_engine_checker.sv
dv/checkers/wv_bdt_score_checker.sv
dv/checkers/wv_cover_bdt_engine.sv
dv/checkers/wv_cover_bdt_score.sv
