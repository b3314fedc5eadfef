// dr_regs_rx of a register unit bench, with the receive timing and epoch
// it exchanges with dr_tdd. The including module declares the request
// port, rx_events, rx_status and rx_timing.

  dr_rx_cfg_t [P-1:0] rx_cfg;
  logic [P-1:0] rx_epoch;
  logic rx_irq;

  dr_regs_rx #(
      .CFG(CFG)
  ) u_regs_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (rx_req_valid),
      .req_ready    (rx_req_ready),
      .req          (rx_req),
      .rsp_valid    (rx_rsp_valid),
      .rsp          (rx_rsp),
      .decision_slot(decision_slot),
      .commit_armed (commit_armed),
      .builds_busy  (builds_busy),
      .commit_take  (commit_take),
      .commit_apply (commit_apply),
      .cfg          (rx_cfg),
      .events       (rx_events),
      .status       (rx_status),
      .epoch        (rx_epoch),
      .irq          (rx_irq)
  );

  always_comb begin
    for (int p = 0; p < P; p++) begin
      rx_timing[p] = rx_cfg[p].timing;
      rx_epoch[p]  = rx_side[p].epoch;
    end
  end
