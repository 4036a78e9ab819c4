// Test names for +TEST
class fx_hj_tests;
  static task run(fx_hj_env env, string name);
    fx_hj_test test;
    env.test_name = name;
    case (name)
      "smoke": begin fx_hj_test_smoke t = new(env); test = t; end
      "partition_boundaries": begin fx_hj_test_partition_boundaries t = new(env); test = t; end
      "partition_one": begin fx_hj_test_partition_one t = new(env); test = t; end
      "partition_empty": begin fx_hj_test_partition_empty t = new(env); test = t; end
      "counts": begin fx_hj_test_counts t = new(env); test = t; end
      "hash_modes": begin fx_hj_test_hash_modes t = new(env); test = t; end
      "count_mismatch": begin fx_hj_test_count_mismatch t = new(env); test = t; end
      "bucket_overflow": begin fx_hj_test_bucket_overflow t = new(env); test = t; end
      "many_matches": begin fx_hj_test_many_matches t = new(env); test = t; end
      "small_buffer": begin fx_hj_test_small_buffer t = new(env); test = t; end
      "no_table": begin fx_hj_test_no_table t = new(env); test = t; end
      "table_full": begin fx_hj_test_table_full t = new(env); test = t; end
      "stale_buckets": begin fx_hj_test_stale_buckets t = new(env); test = t; end
      "read_error": begin fx_hj_test_read_error t = new(env); test = t; end
      "write_error": begin fx_hj_test_write_error t = new(env); test = t; end
      "output_full": begin fx_hj_test_output_full t = new(env); test = t; end
      "reset": begin fx_hj_test_reset t = new(env); test = t; end
      "invalid": begin fx_hj_test_invalid t = new(env); test = t; end
      "enable_refused": begin fx_hj_test_enable_refused t = new(env); test = t; end
      "fetch_error": begin fx_hj_test_fetch_error t = new(env); test = t; end
      "cpl_error": begin fx_hj_test_cpl_error t = new(env); test = t; end
      "cq_full": begin fx_hj_test_cq_full t = new(env); test = t; end
      "interrupt": begin fx_hj_test_interrupt t = new(env); test = t; end
      "registers": begin fx_hj_test_registers t = new(env); test = t; end
      "odd_base": begin fx_hj_test_odd_base t = new(env); test = t; end
      "full_then_error": begin fx_hj_test_full_then_error t = new(env); test = t; end
      "requests_meet": begin fx_hj_test_requests_meet t = new(env); test = t; end
      "table_write_stall": begin fx_hj_test_table_write_stall t = new(env); test = t; end
      "random_mix": begin fx_hj_test_random_mix t = new(env); test = t; end
      "random_errors": begin fx_hj_test_random_errors t = new(env); test = t; end
      "rate_partition": begin fx_hj_test_rate_partition t = new(env); test = t; end
      "rate_build": begin fx_hj_test_rate_build t = new(env); test = t; end
      "rate_probe": begin fx_hj_test_rate_probe t = new(env); test = t; end
      "rate_matches": begin fx_hj_test_rate_matches t = new(env); test = t; end
      "latency_probe": begin fx_hj_test_latency_probe t = new(env); test = t; end
      default: $fatal(1, "unknown test '%s'", name);
    endcase
    env.start();
    test.run();
  endtask
endclass
