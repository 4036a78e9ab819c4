# M01: pair_valid_q of the tuple store leaves reset at 1 instead of 0.
# The store writes a lone tuple only in the table's FLUSH mode, which is
# reached only through a BUILD start, and that start clears the register.
# The table ties pair_pending to its lint sink only, so that net is
# left unmatched. The proof starts both copies from reset
# and needs no other assumption. The table's other parts are left out as
# port-only boxes, so their inputs are compared and their outputs are shared
# free inputs.

[gold]
read_slang gold/rtl/hj/fx_hj_pkg.sv gold/rtl/hj/fx_hj_table_pkg.sv gold/rtl/fx_ram_sp.sv gold/rtl/fx_ram_1r1w.sv equiv/macros_blackbox.sv stubs/fx_hj_table_bucket.sv stubs/fx_hj_table_build.sv stubs/fx_hj_table_directory.sv gold/rtl/hj/fx_hj_table_store.sv stubs/fx_hj_table_probe.sv gold/rtl/hj/fx_hj_table.sv equiv/table_view.sv --top table_view
hierarchy -top table_view
prep -top table_view
memory_map
opt_clean

[gate]
read_slang gate/rtl/hj/fx_hj_pkg.sv gate/rtl/hj/fx_hj_table_pkg.sv gate/rtl/fx_ram_sp.sv gate/rtl/fx_ram_1r1w.sv equiv/macros_blackbox.sv stubs/fx_hj_table_bucket.sv stubs/fx_hj_table_build.sv stubs/fx_hj_table_directory.sv gate/rtl/hj/fx_hj_table_store.sv stubs/fx_hj_table_probe.sv gate/rtl/hj/fx_hj_table.sv equiv/table_view.sv --top table_view
hierarchy -top table_view
prep -top table_view
memory_map
opt_clean

# Reset and the faulted state stay inside one partition
[match table_view]
gold-nomatch first_q
gate-nomatch first_q
gold-nomatch core_rst_n
gate-nomatch core_rst_n
gold-nomatch u_table.rst_n
gate-nomatch u_table.rst_n
gold-nomatch u_table.u_store.pair_valid_q
gate-nomatch u_table.u_store.pair_valid_q
gold-nomatch u_table.mode_q
gate-nomatch u_table.mode_q
gold-nomatch u_table.store_pair_pending
gate-nomatch u_table.store_pair_pending
gold-nomatch u_table.u_store.pair_pending
gate-nomatch u_table.u_store.pair_pending
gold-nomatch u_table.unused_table
gate-nomatch u_table.unused_table

[collect table_view]
group *

[strategy pdr]
use sby
engine abc pdr
