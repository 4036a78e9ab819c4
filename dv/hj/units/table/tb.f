rtl/hj/fx_hj_pkg.sv
rtl/fx_ram_sp.sv
rtl/fx_ram_1r1w.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeregfile_128x64.sv
rtl/hj/fx_hj_table_pkg.sv
rtl/hj/fx_hj_table_bucket.sv
rtl/hj/fx_hj_table_build.sv
rtl/hj/fx_hj_table_directory.sv
rtl/hj/fx_hj_table_store.sv
rtl/hj/fx_hj_table_probe.sv
rtl/hj/fx_hj_table.sv
dv/hj/checkers/fx_hj_table_checker.sv
dv/hj/units/table/tb_fx_hj_table.sv
