// Testbench classes of the hash-join engine
package fx_hj_tb_pkg;
  `include "fx_hj_tb_types.sv"
  `include "fx_hj_ref_model.sv"
  `include "fx_hj_cover.sv"
  `include "fx_hj_job.sv"
  `include "fx_hj_axi_mem.sv"
  `include "fx_hj_axil_driver.sv"
  `include "fx_hj_scoreboard.sv"
  `include "fx_hj_ring_agent.sv"
  `include "fx_hj_env.sv"
  `include "fx_hj_tests.sv"
  `include "fx_hj_tests_perf.sv"
  `include "fx_hj_tests_errors.sv"
  `include "fx_hj_tests_meet.sv"
  `include "fx_hj_test_list.sv"
endpackage
