rtl/fx_pkg.sv
rtl/fx_ram_sp.sv
rtl/fx_ram_1r1w.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeregfile_64x64.sv
rtl/fx_nodecache_fifo.sv
rtl/fx_nodecache_data.sv
rtl/fx_nodecache_tags.sv
rtl/fx_nodecache_mshr.sv
rtl/fx_nodecache_guard.sv
rtl/fx_nodecache_tree.sv
rtl/fx_nodecache_hold.sv
rtl/fx_nodecache_decide.sv
rtl/fx_nodecache_port.sv
rtl/fx_nodecache_slot.sv
rtl/fx_nodecache_bank.sv
rtl/fx_nodecache_queues.sv
rtl/fx_nodecache.sv
dv/checkers/fx_nodecache_checker.sv
dv/units/nodecache/fx_nodecache_tb_if.sv
dv/units/nodecache/fx_nodecache_tb_pkg.sv
dv/units/nodecache/tb_fx_nodecache.sv
