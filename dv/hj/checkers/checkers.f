dv/hj/checkers/fx_hj_partition_checker.sv
