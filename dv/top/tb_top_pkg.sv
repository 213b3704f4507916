// Classes of the top-level testbench
package tb_top_pkg;
  import akm_pkg::*;

  `include "tb_base.svh"
  `include "tb_ref_model.svh"
  `include "tb_bias_model.svh"
  `include "tb_mem_slave.svh"
  `include "tb_ctx.svh"
  `include "tb_axi_master.svh"
  `include "tb_host_agent.svh"
  `include "tb_apb_driver.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"
  `include "tb_tier_tests.svh"
  `include "tb_flip_tests.svh"
  `include "tb_iso_tests.svh"
  `include "tb_all_tests.svh"
  `include "tb_verif_tests.svh"
  `include "tb_close_tests.svh"
  `include "tb_starve_tests.svh"
  `include "tb_iso2_tests.svh"
  `include "tb_migerr_tests.svh"
  `include "tb_port_tests.svh"
endpackage
