+incdir+dv/hj/tb
dv/hj/tb/fx_hj_tb_if.sv
dv/hj/tb/fx_hj_tb_pkg.sv
dv/hj/tb/fx_hj_cover_points.sv
dv/hj/tb/tb_fx_hj_top.sv
