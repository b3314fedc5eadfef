// Transmit-path tests against the reference model
package dr_tx_tests_pkg;
  import dr_pkg::*;
  import dr_tb_pkg::*;
  import dr_model_pkg::*;

  `include "dr_tx_listener.svh"
  `include "dr_tx_test_base.svh"
  `include "dr_tx_carrier_tests.svh"
  `include "dr_tx_commit_tests.svh"
  `include "dr_tx_dpd_tests.svh"
  `include "dr_tx_traffic_tests.svh"
  `include "dr_tx_random_tests.svh"
  `include "dr_tx_bin_tests.svh"
  `include "dr_tx_actuator_tests.svh"
  `include "dr_tx_dpd_random_test.svh"
  `include "dr_tx_output_tests.svh"
  `include "dr_tx_clamp_tests.svh"
  `include "dr_tx_corner_tests.svh"
  `include "dr_tx_burst_tests.svh"
  `include "dr_tx_first_strobe_tests.svh"
  `include "dr_tx_regs_timing_tests.svh"
  `include "dr_tx_pair_tests.svh"
  `include "dr_tx_restart_tests.svh"
  `include "dr_tx_cfr_metrics_test.svh"

  `define DR_TX_TEST(name, class_name) \
    begin \
      automatic dr_test_creator #(class_name) creator = new(); \
      dr_test_registry::add(name, creator); \
    end

  function void register_tests();
    `DR_TX_TEST("tx_fast_carriers", dr_tx_fast_carriers_test)
    `DR_TX_TEST("tx_slow_carriers", dr_tx_slow_carriers_test)
    `DR_TX_TEST("tx_mixed_carriers", dr_tx_mixed_carriers_test)
    `DR_TX_TEST("tx_retune", dr_tx_retune_test)
    `DR_TX_TEST("tx_cfr_retune", dr_tx_cfr_retune_test)
    `DR_TX_TEST("tx_cfr_first", dr_tx_cfr_first_test)
    `DR_TX_TEST("tx_late_arm", dr_tx_late_arm_test)
    `DR_TX_TEST("tx_window_change", dr_tx_window_change_test)
    `DR_TX_TEST("tx_lut", dr_tx_lut_test)
    `DR_TX_TEST("tx_branch", dr_tx_branch_test)
    `DR_TX_TEST("tx_close_windows", dr_tx_close_windows_test)
    `DR_TX_TEST("tx_underflow", dr_tx_underflow_test)
    `DR_TX_TEST("tx_late_enable", dr_tx_late_enable_test)
    `DR_TX_TEST("tx_nco_sync", dr_tx_nco_sync_test)
    `DR_TX_TEST("tx_peak_burst", dr_tx_peak_burst_test)
    `DR_TX_TEST("tx_protect", dr_tx_protect_test)
    `DR_TX_TEST("tx_protect_clear", dr_tx_protect_clear_test)
    `DR_TX_TEST("tx_reset", dr_tx_reset_test)
    `DR_TX_TEST("tx_random", dr_tx_random_test)
    `DR_TX_TEST("tx_strobe_move", dr_tx_strobe_move_test)
    `DR_TX_TEST("tx_bin_edges", dr_tx_bin_edges_test)
    `DR_TX_TEST("tx_dpd_first_load", dr_tx_dpd_first_load_test)
    `DR_TX_TEST("tx_dpd_saturation", dr_tx_dpd_saturation_test)
    `DR_TX_TEST("tx_dpd_edges", dr_tx_dpd_edges_test)
    `DR_TX_TEST("tx_dpd_strobe_commit", dr_tx_dpd_strobe_commit_test)
    `DR_TX_TEST("tx_dpd_random", dr_tx_dpd_random_test)
    `DR_TX_TEST("tx_dpd_reset", dr_tx_dpd_reset_test)
    `DR_TX_TEST("tx_ramps", dr_tx_ramps_test)
    `DR_TX_TEST("tx_protect_edge", dr_tx_protect_edge_test)
    `DR_TX_TEST("tx_meters", dr_tx_meters_test)
    `DR_TX_TEST("tx_clamp", dr_tx_clamp_test)
    `DR_TX_TEST("tx_frame_min", dr_tx_frame_min_test)
    `DR_TX_TEST("tx_corner_tables", dr_tx_corner_tables_test)
    `DR_TX_TEST("tx_corner_swaps", dr_tx_corner_swaps_test)
    `DR_TX_TEST("tx_cfr_burst", dr_tx_cfr_burst_test)
    `DR_TX_TEST("tx_first_strobe_take", dr_tx_first_strobe_take_test)
    `DR_TX_TEST("tx_near_decision", dr_tx_near_decision_test)
    `DR_TX_TEST("tx_peak_clear", dr_tx_peak_clear_test)
    `DR_TX_TEST("tx_pair_swap", dr_tx_pair_swap_test)
    `DR_TX_TEST("tx_pair_protect", dr_tx_pair_protect_test)
    `DR_TX_TEST("tx_build_restart", dr_tx_build_restart_test)
    `DR_TX_TEST("cfr_metrics", dr_tx_cfr_metrics_test)
  endfunction

  `undef DR_TX_TEST
endpackage
