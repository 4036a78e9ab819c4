+incdir+dv/tb
dv/tb/fx_tb_if.sv
dv/tb/fx_tb_pkg.sv
dv/tb/fx_perf_monitor.sv
dv/tb/fx_tests_border.sv
dv/tb/tb_fx_top.sv
