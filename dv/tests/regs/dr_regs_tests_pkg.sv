// Register, commit and reset tests
package dr_regs_tests_pkg;
  import dr_pkg::*;
  import dr_tb_pkg::*;

  `include "dr_regs_test_base.svh"
  `include "regs_access_test.svh"
  `include "regs_back_to_back_test.svh"
  `include "regs_reset_test.svh"
  `include "regs_commit_test.svh"
  `include "regs_irq_test.svh"
  `include "regs_counters_test.svh"
  `include "regs_protect_test.svh"
  `include "regs_shadow_test.svh"
  `include "regs_strobes_test.svh"
  `include "regs_engine_test.svh"
  `include "regs_saturation_test.svh"

  function automatic void register_tests();
    dr_test_creator #(regs_access_test) access = new();
    dr_test_creator #(regs_back_to_back_test) back_to_back = new();
    dr_test_creator #(regs_reset_test) reset = new();
    dr_test_creator #(regs_commit_test) commit = new();
    dr_test_creator #(regs_irq_test) irq = new();
    dr_test_creator #(regs_counters_test) counters = new();
    dr_test_creator #(regs_protect_test) protect = new();
    dr_test_creator #(regs_shadow_test) shadow = new();
    dr_test_creator #(regs_strobes_test) strobes = new();
    dr_test_creator #(regs_engine_test) engine = new();
    dr_test_creator #(regs_saturation_test) saturation = new();

    dr_test_registry::add("regs_access", access);
    dr_test_registry::add("regs_back_to_back", back_to_back);
    dr_test_registry::add("regs_reset", reset);
    dr_test_registry::add("regs_commit", commit);
    dr_test_registry::add("regs_irq", irq);
    dr_test_registry::add("regs_counters", counters);
    dr_test_registry::add("regs_protect", protect);
    dr_test_registry::add("regs_shadow", shadow);
    dr_test_registry::add("regs_strobes", strobes);
    dr_test_registry::add("regs_engine", engine);
    dr_test_registry::add("regs_saturation", saturation);
  endfunction
endpackage
