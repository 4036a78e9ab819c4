[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang fx_hj_pkg.sv fx_ram_1r1w.sv fakeregfile_32x46.sv fx_hj_stream.sv fx_hj_stream_formal.sv --top fx_hj_stream_formal
prep -flatten -top fx_hj_stream_formal
memory_map
opt -fast
opt_clean

[files]
rtl/hj/fx_hj_pkg.sv
rtl/fx_ram_1r1w.sv
dv/macros/fakeregfile_32x46.sv
rtl/hj/fx_hj_stream.sv
dv/hj/formal/fx_hj_stream_formal.sv
