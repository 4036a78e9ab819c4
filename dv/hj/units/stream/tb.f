rtl/hj/fx_hj_pkg.sv
rtl/fx_ram_1r1w.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_64x64.sv
dv/macros/fakeregfile_128x64.sv
rtl/hj/fx_hj_stream.sv
rtl/hj/fx_hj_hash.sv
dv/hj/checkers/fx_hj_stream_checker.sv
dv/hj/checkers/fx_hj_hash_checker.sv
dv/hj/units/stream/tb_fx_hj_stream_pkg.sv
dv/hj/units/stream/tb_fx_hj_stream.sv
