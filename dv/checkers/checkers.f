dv/checkers/fx_frontend_checker.sv
dv/formal/fx_order_pkg.sv
dv/checkers/fx_dispatch_checker.sv
dv/checkers/fx_dispatch_pool_checker.sv
dv/checkers/fx_search_checker.sv
dv/checkers/fx_nodecache_checker.sv
dv/checkers/fx_nodecache_bind.sv
dv/checkers/fx_memory_checker.sv
dv/checkers/fx_update_datapath_checker.sv
dv/checkers/fx_update_checker.sv
dv/checkers/fx_update_modify_checker.sv
dv/checkers/fx_update_latch_checker.sv
dv/checkers/fx_scanset_checker.sv
dv/checkers/fx_border_checker.sv
