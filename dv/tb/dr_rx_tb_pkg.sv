// Receive-side testbench classes
package dr_rx_tb_pkg;
  import dr_pkg::*;
  import dr_tb_pkg::*;

  // Interface handles, filled in by tb_top before the test starts
  virtual dr_adc_if adc_vifs[DR_MAX_PATHS];
  virtual dr_rx_axis_if rx_vifs[DR_MAX_PATHS * DR_MAX_CARRIERS];

  `include "dr_rand_rx.svh"
  `include "dr_adc_model.svh"
  `include "dr_rx_sink.svh"
  `include "dr_rx_monitor.svh"
  `include "dr_rx_coverage.svh"
  `include "dr_rx_env.svh"
endpackage
