rtl/fx_pkg.sv
rtl/fx_update_pkg.sv
rtl/fx_update_datapath_edit.sv
rtl/fx_update_datapath_shape.sv
rtl/fx_update_datapath_count.sv
rtl/fx_update_datapath.sv
rtl/fx_update_tree_latch.sv
rtl/fx_update_latch.sv
rtl/fx_update_visit.sv
rtl/fx_update_modify_plan.sv
rtl/fx_update_modify_tree.sv
rtl/fx_update_modify_release.sv
rtl/fx_update_modify_check.sv
rtl/fx_update_modify.sv
rtl/fx_update_edit.sv
rtl/fx_update_ports.sv
rtl/fx_update_slot_path.sv
rtl/fx_update_slot_decide.sv
rtl/fx_update_pass_load.sv
rtl/fx_update_slot.sv
rtl/fx_update.sv
dv/checkers/fx_update_datapath_checker.sv
dv/checkers/fx_update_checker.sv
dv/checkers/fx_update_modify_checker.sv
dv/checkers/fx_update_latch_checker.sv
dv/units/update/tb_fx_update.sv
