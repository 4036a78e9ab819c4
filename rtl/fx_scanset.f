rtl/fx_pkg.sv
rtl/fx_ram_sp.sv
rtl/fx_scanset_pkg.sv
rtl/fx_scanset_fetch.sv
rtl/fx_scanset_stream.sv
rtl/fx_scanset_merge.sv
rtl/fx_scanset_pack.sv
rtl/fx_scanset_plan.sv
rtl/fx_scanset_build.sv
rtl/fx_scanset.sv
