// Test names for +TEST
class fx_tests;
  static task run(fx_env env, string name);
    fx_test test;
    env.test_name = name;
    case (name)
      "smoke": begin fx_test_smoke t = new(env); test = t; end
      "lookup_random": begin fx_test_lookup_random t = new(env); test = t; end
      "lookup_miss": begin fx_test_lookup_miss t = new(env); test = t; end
      "edges": begin fx_test_edges t = new(env); test = t; end
      "empty_single": begin fx_test_empty_single t = new(env); test = t; end
      "chained": begin fx_test_chained t = new(env); test = t; end
      "invalid": begin fx_test_invalid t = new(env); test = t; end
      "cq_full": begin fx_test_cq_full t = new(env); test = t; end
      "two_blocked": begin fx_test_two_blocked t = new(env); test = t; end
      "fetch_error": begin fx_test_fetch_error t = new(env); test = t; end
      "node_error": begin fx_test_node_error t = new(env); test = t; end
      "reset": begin fx_test_reset t = new(env); test = t; end
      "interrupts": begin fx_test_interrupts t = new(env); test = t; end
      "registers": begin fx_test_registers t = new(env); test = t; end
      "latency": begin fx_test_latency t = new(env); test = t; end
      "throughput_one_ring": begin fx_test_throughput t = new(env, 8'h01); test = t; end
      "throughput_eight_rings": begin fx_test_throughput t = new(env, 8'hff); test = t; end
      "throughput_depth4_one_ring": begin fx_test_throughput t = new(env, 8'h01, 4); test = t; end
      "throughput_depth4_eight_rings": begin fx_test_throughput t = new(env, 8'hff, 4); test = t; end
      "bandwidth": begin fx_test_bandwidth t = new(env); test = t; end
      "same_key": begin fx_test_same_key t = new(env); test = t; end
      "fatal": begin fx_test_fatal t = new(env); test = t; end
      "tree_swap": begin fx_test_tree_swap t = new(env); test = t; end
      "update_random": begin fx_test_update_random t = new(env); test = t; end
      "latency_mix": begin fx_test_latency_mix t = new(env); test = t; end
      "latency_mix_one_tree": begin fx_test_latency_mix t = new(env, fx_test_latency_mix::MixOneTree); test = t; end
      "latency_mix_full_leaves": begin
        fx_test_latency_mix t = new(env, fx_test_latency_mix::MixFullLeaves);
        test = t;
      end
      "latency_mix_full_leaves_four_trees": begin
        fx_test_latency_mix t = new(env, fx_test_latency_mix::MixFullLeavesFourTrees);
        test = t;
      end
      "latency_mix_short_pool": begin
        fx_test_latency_mix t = new(env, fx_test_latency_mix::MixShortPool);
        test = t;
      end
      "latency_mix_short_pool_four_trees": begin
        fx_test_latency_mix t = new(env, fx_test_latency_mix::MixShortPoolFourTrees);
        test = t;
      end
      "cache_port_saturation": begin fx_test_cache_port_saturation t = new(env); test = t; end
      "scan_set_random": begin fx_test_scan_set_random t = new(env); test = t; end
      "reclaim_long": begin fx_test_reclaim_long t = new(env); test = t; end
      "root_split_race": begin fx_test_root_split_race t = new(env); test = t; end
      "collapse_probe": begin fx_test_collapse_probe t = new(env); test = t; end
      "no_space": begin fx_test_no_space t = new(env); test = t; end
      "shrink_grow": begin fx_test_shrink_grow t = new(env); test = t; end
      "sibling_race": begin fx_test_sibling_race t = new(env); test = t; end
      "last_key_race": begin fx_test_last_key_race t = new(env); test = t; end
      "merge_storm": begin fx_test_merge_storm t = new(env); test = t; end
      "reuse_after_merge": begin fx_test_reuse_after_merge t = new(env); test = t; end
      "stack_thresholds": begin fx_test_stack_thresholds t = new(env); test = t; end
      "flush_restore": begin fx_test_flush_restore t = new(env); test = t; end
      "protocol_cases": begin fx_test_protocol_cases t = new(env); test = t; end
      "reset_update": begin fx_test_reset_traffic t = new(env, fx_test_reset_traffic::ModeUpdate); test = t; end
      "reset_scan": begin fx_test_reset_traffic t = new(env, fx_test_reset_traffic::ModeScan); test = t; end
      "reset_set": begin fx_test_reset_traffic t = new(env, fx_test_reset_traffic::ModeSet); test = t; end
      "fatal_modify": begin fx_test_fatal_modify t = new(env); test = t; end
      "fatal_second_pass": begin fx_test_fatal_second_pass t = new(env); test = t; end
      "fatal_split": begin fx_test_fatal_second_pass t = new(env, 1); test = t; end
      "tree_fault": begin fx_test_tree_fault t = new(env); test = t; end
      "set_error": begin fx_test_set_error t = new(env); test = t; end
      "prefetch_error": begin fx_test_prefetch_error t = new(env); test = t; end
      "set_error_build": begin fx_test_set_error_build t = new(env); test = t; end
      "flush_traffic": begin fx_test_flush_traffic t = new(env); test = t; end
      "ring_reenable": begin fx_test_ring_reenable t = new(env); test = t; end
      "pool_write_busy": begin fx_test_pool_write_busy t = new(env); test = t; end
      "tree_fault_scan": begin fx_test_scan_fault t = new(env); test = t; end
      "update_fault_delete": begin fx_test_update_fault t = new(env, 1, 0); test = t; end
      "update_fault_insert": begin fx_test_update_fault t = new(env, 0, 1); test = t; end
      "set_fault_halt": begin fx_test_set_fault_halt t = new(env); test = t; end
      "leaf_edit_pair": begin fx_test_leaf_edit_pair t = new(env); test = t; end
      "leaf_edit_parent_split": begin fx_test_leaf_edit_parent_split t = new(env); test = t; end
      "lookup_during_edit": begin fx_test_lookup_during_edit t = new(env); test = t; end
      "count_add_race": begin fx_test_count_add_race t = new(env); test = t; end
      "leaf_fill_race": begin fx_test_leaf_fill_race t = new(env); test = t; end
      "no_space_exclusive": begin fx_test_no_space_exclusive t = new(env); test = t; end
      "reset_latch_traffic": begin fx_test_reset_latch_traffic t = new(env); test = t; end
      "latch_release_waiters": begin fx_test_latch_release_waiters t = new(env); test = t; end
      "no_space_recover": begin fx_test_no_space_recover t = new(env); test = t; end
      "evicted_ancestor": begin fx_test_evicted_ancestor t = new(env); test = t; end
      "scan_beside_merges": begin fx_test_scan_beside_merges t = new(env); test = t; end
      "ring_reenable_refused": begin fx_test_ring_reenable_refused t = new(env); test = t; end
      "set_reuse_freed": begin fx_test_set_reuse_freed t = new(env); test = t; end
      "status_cover": begin fx_test_status_cover t = new(env); test = t; end
      "fence_inf_values": begin fx_test_fence_inf_values t = new(env); test = t; end
      "pred_right_link": begin fx_test_pred_right_link t = new(env); test = t; end
      "entry0_first_key": begin fx_test_entry0_first_key t = new(env); test = t; end
      "update_fault_sibling_upper": begin fx_test_update_fault_sibling_upper t = new(env); test = t; end
      "ring_restart_fetch": begin fx_test_ring_restart_fetch t = new(env); test = t; end
      "ring_restart_waiting": begin fx_test_ring_restart_waiting t = new(env); test = t; end
      "cpl_backpressure": begin fx_test_cpl_backpressure t = new(env); test = t; end
      "reserve_contention": begin fx_test_reserve_contention t = new(env); test = t; end
      "root_change_lookups": begin fx_test_root_change_lookups t = new(env); test = t; end
      "port_mix_saturation": begin fx_test_port_mix_saturation t = new(env); test = t; end
      "miss_beside_victim": begin fx_test_miss_beside_victim t = new(env); test = t; end
      "no_space_ring_order": begin fx_test_no_space_ring_order t = new(env); test = t; end
      "no_space_rings_order": begin fx_test_no_space_rings_order t = new(env); test = t; end
      "no_space_set_order": begin fx_test_no_space_set_order t = new(env); test = t; end
      "pool_delete_before": begin fx_test_pool_delete_before t = new(env); test = t; end
      "pool_delete_after": begin fx_test_pool_delete_after t = new(env); test = t; end
      "pool_set_then_inserts": begin fx_test_pool_set_then_inserts t = new(env); test = t; end
      "pool_set_limbo": begin fx_test_pool_set_limbo t = new(env); test = t; end
      "pool_threshold": begin fx_test_pool_threshold t = new(env); test = t; end
      "split_storm_parents": begin fx_test_split_storm_parents t = new(env); test = t; end
      "split_storm_neighbours": begin fx_test_split_storm_neighbours t = new(env); test = t; end
      "split_storm_cascade": begin fx_test_split_storm_cascade t = new(env); test = t; end
      "split_storm_short_pool": begin fx_test_split_storm_short_pool t = new(env); test = t; end
      "pool_short_burst": begin fx_test_pool_short_burst t = new(env); test = t; end
      "pool_delete_beside": begin fx_test_pool_delete_beside t = new(env); test = t; end
      "pool_delete_unretired": begin fx_test_pool_delete_unretired t = new(env); test = t; end
      "pool_mark_leak": begin fx_test_pool_mark_leak t = new(env); test = t; end
      default: $fatal(1, "unknown test '%s'", name);
    endcase
    env.start();
    test.run();
  endtask
endclass
