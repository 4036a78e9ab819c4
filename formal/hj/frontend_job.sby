[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang fx_hj_pkg.sv fx_hj_frontend_job.sv fx_hj_frontend_job_formal.sv --top fx_hj_frontend_job_formal
prep -flatten -top fx_hj_frontend_job_formal

[files]
rtl/hj/fx_hj_pkg.sv
rtl/hj/fx_hj_frontend_job.sv
dv/hj/formal/fx_hj_frontend_job_formal.sv
