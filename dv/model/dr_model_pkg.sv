// Transaction-level reference model of the transmit path
package dr_model_pkg;
  import dr_pkg::*;

  `include "dr_model_math.svh"
  `include "dr_duc_model.svh"
  `include "dr_rx_agc_model.svh"
  `include "dr_ddc_model.svh"
  `include "dr_rx_path_model.svh"
  `include "dr_cfr_model.svh"
  `include "dr_dpd_model.svh"
  `include "dr_txout_model.svh"
  `include "dr_tdd_model.svh"
  `include "dr_rx_window_model.svh"
  `include "dr_path_model.svh"
  `include "dr_tx_model.svh"
  `include "dr_scoreboard.svh"
  `include "dr_cap_model.svh"
endpackage
