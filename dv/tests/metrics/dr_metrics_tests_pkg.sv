// Tests that feed the Python measurements and check the testbench models
package dr_metrics_tests_pkg;
  import dr_pkg::*;
  import dr_tb_pkg::*;

  `include "cfr_metrics_test.svh"
  `include "tb_models_test.svh"
  `include "tb_models_dual_test.svh"

  function automatic void register_tests();
    dr_test_creator #(cfr_metrics_test) cfr_metrics = new();
    dr_test_creator #(tb_models_test)   tb_models = new();
    dr_test_creator #(tb_models_dual_test) tb_models_dual = new();

    dr_test_registry::add("cfr_metrics", cfr_metrics);
    dr_test_registry::add("tb_models", tb_models);
    dr_test_registry::add("tb_models_dual", tb_models_dual);
  endfunction
endpackage
