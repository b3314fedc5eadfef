// dr_tdd of a register unit bench. The including module declares clk,
// rst_n, CFG and P, the timer inputs and rx_timing.

  logic commit_take;
  logic commit_apply;
  logic timer_sync;
  logic commit_deferred;
  logic table_late;
  logic strobe_mismatch;
  logic strobe_missing;
  dr_side_t [P-1:0] side;
  dr_rx_side_t [P-1:0] rx_side;
  logic [P-1:0] rx_switch;

  dr_tdd #(
      .CFG(CFG)
  ) u_tdd (
      .clk               (clk),
      .rst_n             (rst_n),
      .frame_strobe      (frame_strobe),
      .shadow_table      (shadow_table),
      .shadow_path_enable(shadow_path_enable),
      .commit_armed      (commit_armed),
      .builds_busy       (builds_busy),
      .commit_take       (commit_take),
      .commit_apply      (commit_apply),
      .timer_sync        (timer_sync),
      .commit_deferred   (commit_deferred),
      .table_late        (table_late),
      .strobe_mismatch   (strobe_mismatch),
      .strobe_missing    (strobe_missing),
      .side              (side),
      .rx_timing         (rx_timing),
      .rx_side           (rx_side),
      .rx_switch         (rx_switch)
  );
