[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang fx_hj_pkg.sv fx_ram_1r1w.sv fx_hj_output.sv fx_hj_output_formal.sv --top fx_hj_output_formal
prep -flatten -top fx_hj_output_formal
memory_map
opt -fast
opt_clean

[files]
rtl/hj/fx_hj_pkg.sv
rtl/fx_ram_1r1w.sv
rtl/hj/fx_hj_output.sv
dv/hj/formal/fx_hj_output_formal.sv
