rtl/hj/fx_hj_pkg.sv
rtl/fx_rst_sync.sv
rtl/fx_ram_sp.sv
rtl/fx_ram_1r1w.sv
rtl/hj/fx_hj_frontend_csr.sv
rtl/hj/fx_hj_frontend_fetch.sv
rtl/hj/fx_hj_frontend_job.sv
rtl/hj/fx_hj_frontend_cpl.sv
rtl/hj/fx_hj_frontend.sv
rtl/hj/fx_hj_stream.sv
rtl/hj/fx_hj_hash.sv
rtl/hj/fx_hj_partition_fifo.sv
rtl/hj/fx_hj_partition_lines.sv
rtl/hj/fx_hj_partition.sv
rtl/hj/fx_hj_table_pkg.sv
rtl/hj/fx_hj_table_bucket.sv
rtl/hj/fx_hj_table_build.sv
rtl/hj/fx_hj_table_directory.sv
rtl/hj/fx_hj_table_store.sv
rtl/hj/fx_hj_table_probe.sv
rtl/hj/fx_hj_table.sv
rtl/hj/fx_hj_output.sv
rtl/hj/fx_hj_memory_skid.sv
rtl/hj/fx_hj_memory.sv
rtl/hj/fx_hj_top.sv
