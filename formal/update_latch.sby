[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang fx_pkg.sv fx_update_latch.sv fx_update_latch_formal.sv --top fx_update_latch_formal -G LatchKeyWidth=4
prep -top fx_update_latch_formal

[files]
rtl/fx_pkg.sv
rtl/fx_update_latch.sv
dv/formal/fx_update_latch_formal.sv
