# M08: buffer_write_q of the hash table leaves reset at 1 instead of 0.
# A tuple enters the input buffer only in the BUILD or PROBE mode, and the
# job start that enters either mode clears both buffer pointers first, as
# does an abort. The proof starts both copies from reset and needs no other
# assumption. The table's parts are left out as port-only boxes, so their
# inputs are compared and their outputs are shared free inputs.

[gold]
read_slang gold/rtl/hj/fx_hj_pkg.sv gold/rtl/hj/fx_hj_table_pkg.sv gold/rtl/fx_ram_sp.sv gold/rtl/fx_ram_1r1w.sv equiv/macros_blackbox.sv stubs/fx_hj_table_bucket.sv stubs/fx_hj_table_build.sv stubs/fx_hj_table_directory.sv stubs/fx_hj_table_store.sv stubs/fx_hj_table_probe.sv gold/rtl/hj/fx_hj_table.sv equiv/table_view.sv --top table_view
hierarchy -top table_view
prep -top table_view
memory_map
opt_clean

[gate]
read_slang gate/rtl/hj/fx_hj_pkg.sv gate/rtl/hj/fx_hj_table_pkg.sv gate/rtl/fx_ram_sp.sv gate/rtl/fx_ram_1r1w.sv equiv/macros_blackbox.sv stubs/fx_hj_table_bucket.sv stubs/fx_hj_table_build.sv stubs/fx_hj_table_directory.sv stubs/fx_hj_table_store.sv stubs/fx_hj_table_probe.sv gate/rtl/hj/fx_hj_table.sv equiv/table_view.sv --top table_view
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
gold-nomatch u_table.buffer_write_q
gate-nomatch u_table.buffer_write_q
gold-nomatch u_table.mode_q
gate-nomatch u_table.mode_q

[collect table_view]
group *

[strategy pdr]
use sby
engine abc pdr
