[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang fx_pkg.sv fx_order_pkg.sv fx_ram_1r1w.sv fx_dispatch_pkg.sv fx_dispatch_start.sv fx_dispatch_retire.sv fx_dispatch_result.sv fx_dispatch_pool.sv fx_dispatch.sv fx_dispatch_formal.sv --top fx_dispatch_formal
prep -top fx_dispatch_formal
memory_map -rom-only

[files]
rtl/fx_pkg.sv
dv/formal/fx_order_pkg.sv
rtl/fx_ram_1r1w.sv
rtl/fx_dispatch_pkg.sv
rtl/fx_dispatch_start.sv
rtl/fx_dispatch_retire.sv
rtl/fx_dispatch_result.sv
rtl/fx_dispatch_pool.sv
rtl/fx_dispatch.sv
dv/formal/fx_dispatch_formal.sv
