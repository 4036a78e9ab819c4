rtl/fx_pkg.sv
rtl/fx_ram_1r1w.sv
dv/macros/fakeregfile_32x46.sv
rtl/fx_dispatch_pkg.sv
rtl/fx_dispatch_start.sv
rtl/fx_dispatch_retire.sv
rtl/fx_dispatch_result.sv
rtl/fx_dispatch_pool.sv
rtl/fx_dispatch.sv
dv/formal/fx_order_pkg.sv
dv/checkers/fx_dispatch_checker.sv
dv/checkers/fx_dispatch_pool_checker.sv
dv/units/dispatch/tb_fx_dispatch_pkg.sv
dv/units/dispatch/tb_fx_dispatch.sv
