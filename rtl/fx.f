rtl/fx_pkg.sv
rtl/fx_rst_sync.sv
rtl/fx_ram_sp.sv
rtl/fx_ram_1r1w.sv
rtl/fx_frontend_csr.sv
rtl/fx_frontend_fetch.sv
rtl/fx_frontend_decode.sv
rtl/fx_frontend_cpl.sv
rtl/fx_frontend.sv
rtl/fx_dispatch_pkg.sv
rtl/fx_dispatch_start.sv
rtl/fx_dispatch_retire.sv
rtl/fx_dispatch_result.sv
rtl/fx_dispatch_pool.sv
rtl/fx_dispatch.sv
rtl/fx_search_pkg.sv
rtl/fx_search_arbiter.sv
rtl/fx_search_compare.sv
rtl/fx_search_select.sv
rtl/fx_search_start.sv
rtl/fx_search_tree_read.sv
rtl/fx_search_publish.sv
rtl/fx_search_pass.sv
rtl/fx_search.sv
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
rtl/fx_memory_fifo.sv
rtl/fx_memory_skid.sv
rtl/fx_memory_sum.sv
rtl/fx_memory_read.sv
rtl/fx_memory_wbuf.sv
rtl/fx_memory_write.sv
rtl/fx_memory_inval.sv
rtl/fx_memory_limbo.sv
rtl/fx_memory_stack.sv
rtl/fx_memory_alloc.sv
rtl/fx_memory.sv
rtl/fx_update_pkg.sv
rtl/fx_update_datapath_count.sv
rtl/fx_update_datapath_edit.sv
rtl/fx_update_datapath_shape.sv
rtl/fx_update_datapath.sv
rtl/fx_update_tree_latch.sv
rtl/fx_update_latch.sv
rtl/fx_update_visit.sv
rtl/fx_update_modify_plan.sv
rtl/fx_update_modify_tree.sv
rtl/fx_update_modify_release.sv
rtl/fx_update_modify_check.sv
rtl/fx_update_modify.sv
rtl/fx_update_edit.sv
rtl/fx_update_ports.sv
rtl/fx_update_slot_path.sv
rtl/fx_update_slot_decide.sv
rtl/fx_update_pass_load.sv
rtl/fx_update_slot.sv
rtl/fx_update.sv
rtl/fx_scanset_pkg.sv
rtl/fx_scanset_fetch.sv
rtl/fx_scanset_stream.sv
rtl/fx_scanset_merge.sv
rtl/fx_scanset_pack.sv
rtl/fx_scanset_plan.sv
rtl/fx_scanset_build.sv
rtl/fx_scanset.sv
rtl/fx_top.sv
