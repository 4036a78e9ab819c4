rtl/hj/fx_hj_pkg.sv
rtl/fx_ram_1r1w.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
rtl/hj/fx_hj_output.sv
dv/hj/checkers/fx_hj_output_checker.sv
dv/hj/units/output/tb_fx_hj_output.sv
