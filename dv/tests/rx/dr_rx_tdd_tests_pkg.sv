// Receive timing tests with their own calculation, no reference model
package dr_rx_tdd_tests_pkg;
  import dr_pkg::*;
  import dr_tb_pkg::*;
  import dr_rx_tb_pkg::*;

  `include "dr_rx_regs.svh"
  `include "dr_rx_window_calc.svh"
  `include "dr_rx_tdd_tests.svh"

  function void register_tests();
    automatic dr_test_creator #(dr_rx_tdd_timing_test) creator = new();
    dr_test_registry::add("rx_tdd_timing", creator);
  endfunction
endpackage
