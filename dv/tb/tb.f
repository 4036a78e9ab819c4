+incdir+dv/tb
dv/tb/fx_tb_if.sv
dv/tb/fx_tb_pkg.sv
dv/tb/fx_perf_monitor.sv
dv/tb/fx_border_watch.sv
dv/tb/tb_fx_top.sv
