rtl/fx_pkg.sv
rtl/fx_search_pkg.sv
rtl/fx_search_arbiter.sv
rtl/fx_search_compare.sv
rtl/fx_search_select.sv
rtl/fx_search.sv
dv/checkers/fx_search_checker.sv
dv/units/search/tb_fx_search.sv
