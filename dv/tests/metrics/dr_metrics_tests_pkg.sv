// Tests that check the testbench models against NumPy
package dr_metrics_tests_pkg;
  import dr_pkg::*;
  import dr_tb_pkg::*;

  `include "tb_models_test.svh"
  `include "tb_models_dual_test.svh"

  function automatic void register_tests();
    dr_test_creator #(tb_models_test) tb_models = new();
    dr_test_creator #(tb_models_dual_test) tb_models_dual = new();

    dr_test_registry::add("tb_models", tb_models);
    dr_test_registry::add("tb_models_dual", tb_models_dual);
  endfunction
endpackage
