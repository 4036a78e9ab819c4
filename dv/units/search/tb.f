rtl/fx_pkg.sv
rtl/fx_ram_1r1w.sv
dv/macros/fakeregfile_32x46.sv
dv/macros/fakeregfile_128x64.sv
rtl/fx_search_pkg.sv
rtl/fx_search_arbiter.sv
rtl/fx_search_compare.sv
rtl/fx_search_select.sv
rtl/fx_search_start.sv
rtl/fx_search_tree_read.sv
rtl/fx_search_publish.sv
rtl/fx_search_pass.sv
rtl/fx_search.sv
dv/checkers/fx_search_checker.sv
dv/units/search/tb_fx_search.sv
