dv/hj/checkers/fx_hj_hash_checker.sv
