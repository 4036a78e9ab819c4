rtl/fx_pkg.sv
rtl/fx_update_pkg.sv
rtl/fx_update_datapath_edit.sv
rtl/fx_update_datapath_shape.sv
rtl/fx_update_datapath_count.sv
rtl/fx_update_datapath.sv
dv/checkers/fx_update_datapath_checker.sv
dv/units/update_datapath/fx_update_datapath_tb_pkg.sv
dv/units/update_datapath/tb_fx_update_datapath.sv
