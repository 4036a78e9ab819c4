dv/hj/checkers/fx_hj_table_checker.sv
