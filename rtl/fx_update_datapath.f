rtl/fx_pkg.sv
rtl/fx_update_pkg.sv
rtl/fx_update_datapath_count.sv
rtl/fx_update_datapath_edit.sv
rtl/fx_update_datapath_shape.sv
rtl/fx_update_datapath.sv
