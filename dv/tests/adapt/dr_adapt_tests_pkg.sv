// Adaptation engine tests at the top level
package dr_adapt_tests_pkg;
  import dr_pkg::*;
  import dr_tb_pkg::*;
  import dr_model_pkg::*;
  import dr_tx_tests_pkg::*;
  import dr_adapt_probe_pkg::*;

  `include "dr_adapt_map.svh"
  `include "dr_adapt_listener.svh"
  `include "dr_adapt_test_base.svh"
  `include "dr_adapt_loop_tests.svh"
  `include "dr_adapt_port_tests.svh"
  `include "dr_adapt_corner_tests.svh"
  `include "dr_adapt_protect_tests.svh"
  `include "dr_adapt_event_tests.svh"
  `include "dr_adapt_eight_tests.svh"
  `include "dr_adapt_gain_tests.svh"
  `include "dr_adapt_rules_tests.svh"
  `include "dr_adapt_capread_tests.svh"
  `include "dr_adapt_path_tests.svh"
  `include "dr_adapt_clamp_tests.svh"
  `include "dr_adapt_lock_tests.svh"
  `include "dr_adapt_drain_tests.svh"
  `include "dr_adapt_enable_tests.svh"
  `include "dr_adapt_mute_tests.svh"

  `define DR_ADAPT_TEST(name, class_name) \
    begin \
      automatic dr_test_creator #(class_name) creator = new(); \
      dr_test_registry::add(name, creator); \
    end

  function void register_tests();
    `DR_ADAPT_TEST("adapt_closed_loop", dr_adapt_closed_loop_test)
    `DR_ADAPT_TEST("adapt_port_loads", dr_adapt_port_loads_test)
    `DR_ADAPT_TEST("adapt_lstsq", dr_adapt_lstsq_test)
    `DR_ADAPT_TEST("adapt_ref_gain", dr_adapt_ref_gain_test)
    `DR_ADAPT_TEST("adapt_overrange", dr_adapt_overrange_test)
    `DR_ADAPT_TEST("adapt_low_drive", dr_adapt_low_drive_test)
    `DR_ADAPT_TEST("adapt_drift", dr_adapt_drift_test)
    `DR_ADAPT_TEST("adapt_long", dr_adapt_long_test)
    `DR_ADAPT_TEST("adapt_structure", dr_adapt_structure_test)
    `DR_ADAPT_TEST("adapt_pending", dr_adapt_pending_test)
    `DR_ADAPT_TEST("adapt_empty_symbol", dr_adapt_empty_symbol_test)
    `DR_ADAPT_TEST("tx_dpd_immediate_swap", dr_tx_dpd_immediate_swap_test)
    `DR_ADAPT_TEST("adapt_protect_other", dr_adapt_protect_other_test)
    `DR_ADAPT_TEST("adapt_protect_captured", dr_adapt_protect_captured_test)
    `DR_ADAPT_TEST("adapt_events", dr_adapt_events_test)
    `DR_ADAPT_TEST("adapt_eight", dr_adapt_eight_test)
    `DR_ADAPT_TEST("adapt_gain_step", dr_adapt_gain_step_test)
    `DR_ADAPT_TEST("adapt_tdd_commit", dr_adapt_tdd_commit_test)
    `DR_ADAPT_TEST("adapt_floor_p8", dr_adapt_floor_p8_test)
    `DR_ADAPT_TEST("adapt_visit_order", dr_adapt_visit_order_test)
    `DR_ADAPT_TEST("adapt_identity_rollback", dr_adapt_identity_rollback_test)
    `DR_ADAPT_TEST("adapt_rescale_capture", dr_adapt_rescale_capture_test)
    `DR_ADAPT_TEST("adapt_capture_read", dr_adapt_capture_read_test)
    `DR_ADAPT_TEST("adapt_path_rejects", dr_adapt_path_rejects_test)
    `DR_ADAPT_TEST("adapt_path_reload", dr_adapt_path_reload_test)
    `DR_ADAPT_TEST("adapt_protect_phases", dr_adapt_protect_phases_test)
    `DR_ADAPT_TEST("adapt_engine_clamp", dr_adapt_engine_clamp_test)
    `DR_ADAPT_TEST("adapt_sw_lock", dr_adapt_sw_lock_test)
    `DR_ADAPT_TEST("adapt_lock_drain", dr_adapt_drain_test)
    `DR_ADAPT_TEST("adapt_enable_load", dr_adapt_enable_load_test)
    `DR_ADAPT_TEST("adapt_mute_ref_gain", dr_adapt_mute_test)
  endfunction

  `undef DR_ADAPT_TEST
endpackage
