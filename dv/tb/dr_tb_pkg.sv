// Darter-DFE top-level testbench classes
package dr_tb_pkg;
  import dr_pkg::*;

  `include "dr_report.svh"
  `include "dr_listener.svh"
  `include "dr_complex.svh"
  `include "dr_reg_map.svh"
  `include "dr_regs_model.svh"
  `include "dr_axil_driver.svh"
  `include "dr_carrier_source.svh"
  `include "dr_carrier_monitor.svh"
  `include "dr_dac_monitor.svh"
  `include "dr_strobe_gen.svh"
  `include "dr_watchdog.svh"
  `include "dr_reset_checker.svh"
  `include "dr_pa_model.svh"
  `include "dr_obs_model.svh"
  `include "dr_coverage.svh"
  `include "dr_env.svh"
  `include "dr_rand_item.svh"
  `include "dr_rand_carrier.svh"
  `include "dr_rand_dpd.svh"
  `include "dr_rand_path.svh"
  `include "dr_rand_tdd.svh"
  `include "dr_rand_engine.svh"
  `include "dr_test_registry.svh"
  `include "dr_test_base.svh"
endpackage
