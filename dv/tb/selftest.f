+incdir+dv/tb
rtl/fx_pkg.sv
dv/tb/fx_tb_if.sv
dv/tb/fx_tb_pkg.sv
dv/tb/tb_selftest.sv
