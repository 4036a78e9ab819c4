rtl/fx_pkg.sv
rtl/fx_ram_sp.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_256x256.sv
rtl/fx_memory_sum.sv
rtl/fx_memory_fifo.sv
rtl/fx_memory_skid.sv
rtl/fx_memory_read.sv
rtl/fx_memory_wbuf.sv
rtl/fx_memory_write.sv
rtl/fx_memory_inval.sv
rtl/fx_memory_limbo.sv
rtl/fx_memory_stack.sv
rtl/fx_memory_alloc.sv
rtl/fx_memory.sv
dv/checkers/fx_memory_checker.sv
dv/units/memory/fx_memory_if.sv
dv/units/memory/fx_memory_tb_pkg.sv
dv/units/memory/tb_fx_memory.sv
