dv/hj/checkers/fx_hj_frontend_checker.sv
dv/hj/checkers/fx_hj_frontend_csr_checker.sv
dv/hj/checkers/fx_hj_frontend_job_checker.sv
dv/hj/checkers/fx_hj_memory_checker.sv
dv/hj/checkers/fx_hj_stream_checker.sv
dv/hj/checkers/fx_hj_hash_checker.sv
dv/hj/checkers/fx_hj_partition_checker.sv
dv/hj/checkers/fx_hj_table_checker.sv
dv/hj/checkers/fx_hj_output_checker.sv
