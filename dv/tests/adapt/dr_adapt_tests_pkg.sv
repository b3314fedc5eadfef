// Adaptation engine tests at the top level
package dr_adapt_tests_pkg;
  import dr_pkg::*;
  import dr_tb_pkg::*;
  import dr_model_pkg::*;
  import dr_tx_tests_pkg::*;

  `include "dr_adapt_map.svh"
  `include "dr_adapt_listener.svh"
  `include "dr_adapt_test_base.svh"
  `include "dr_adapt_loop_tests.svh"
  `include "dr_adapt_port_tests.svh"

  `define DR_ADAPT_TEST(name, class_name) \
    begin \
      automatic dr_test_creator #(class_name) creator = new(); \
      dr_test_registry::add(name, creator); \
    end

  function void register_tests();
    `DR_ADAPT_TEST("adapt_closed_loop", dr_adapt_closed_loop_test)
    `DR_ADAPT_TEST("adapt_port_loads", dr_adapt_port_loads_test)
  endfunction

  `undef DR_ADAPT_TEST
endpackage
