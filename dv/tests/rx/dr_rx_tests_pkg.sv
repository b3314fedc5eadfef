// Receive-chain tests against the reference model
package dr_rx_tests_pkg;
  import dr_pkg::*;
  import dr_tb_pkg::*;
  import dr_rx_tb_pkg::*;
  import dr_model_pkg::*;

  `include "dr_rx_regs.svh"
  `include "dr_rx_chain_model.svh"
  `include "dr_rx_scoreboard.svh"
  `include "dr_rx_model_listener.svh"
  `include "dr_rx_test_base.svh"
  `include "dr_rx_tests.svh"

  `define DR_RX_TEST(name, class_name) \
    begin \
      automatic dr_test_creator #(class_name) creator = new(); \
      dr_test_registry::add(name, creator); \
    end

  function void register_tests();
    `DR_RX_TEST("rx_basic", dr_rx_basic_test)
    `DR_RX_TEST("rx_p8", dr_rx_p8_test)
    `DR_RX_TEST("rx_agc_leakage", dr_rx_agc_leakage_test)
    `DR_RX_TEST("rx_frame_switch", dr_rx_frame_switch_test)
    `DR_RX_TEST("rx_disable_held", dr_rx_disable_held_test)
    `DR_RX_TEST("rx_reset", dr_rx_reset_test)
    `DR_RX_TEST("rx_strobe_resync", dr_rx_strobe_resync_test)
  endfunction

  `undef DR_RX_TEST
endpackage
