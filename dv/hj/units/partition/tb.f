rtl/hj/fx_hj_pkg.sv
rtl/fx_ram_sp.sv
rtl/fx_ram_1r1w.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeregfile_128x64.sv
rtl/hj/fx_hj_partition_fifo.sv
rtl/hj/fx_hj_partition_lines.sv
rtl/hj/fx_hj_partition.sv
dv/hj/checkers/fx_hj_partition_checker.sv
dv/hj/units/partition/tb_fx_hj_partition_pkg.sv
dv/hj/units/partition/tb_fx_hj_partition.sv
