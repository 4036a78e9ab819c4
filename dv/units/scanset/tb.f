rtl/fx_pkg.sv
rtl/fx_ram_sp.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_256x256.sv
rtl/fx_scanset_pkg.sv
rtl/fx_scanset_fetch.sv
rtl/fx_scanset_stream.sv
rtl/fx_scanset_merge.sv
rtl/fx_scanset_pack.sv
rtl/fx_scanset_plan.sv
rtl/fx_scanset_build.sv
rtl/fx_scanset.sv
dv/checkers/fx_scanset_checker.sv
dv/units/scanset/tb_fx_scanset.sv
