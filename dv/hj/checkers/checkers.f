dv/hj/checkers/fx_hj_frontend_checker.sv
dv/hj/checkers/fx_hj_memory_checker.sv
