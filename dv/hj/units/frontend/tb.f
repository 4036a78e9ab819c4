rtl/hj/fx_hj_pkg.sv
rtl/hj/fx_hj_frontend_csr.sv
rtl/hj/fx_hj_frontend_fetch.sv
rtl/hj/fx_hj_frontend_job.sv
rtl/hj/fx_hj_frontend_cpl.sv
rtl/hj/fx_hj_frontend.sv
rtl/hj/fx_hj_memory_skid.sv
rtl/hj/fx_hj_memory.sv
dv/hj/checkers/fx_hj_frontend_checker.sv
dv/hj/checkers/fx_hj_frontend_csr_checker.sv
dv/hj/checkers/fx_hj_frontend_job_checker.sv
dv/hj/checkers/fx_hj_memory_checker.sv
dv/hj/units/frontend/tb_fx_hj_frontend_if.sv
dv/hj/units/frontend/tb_fx_hj_frontend_pkg.sv
dv/hj/units/frontend/tb_fx_hj_frontend.sv
