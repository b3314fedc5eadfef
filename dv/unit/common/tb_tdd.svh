// dr_tdd of a register unit bench. The including module declares clk,
// rst_n, CFG and P, the timer inputs and rx_timing.

  logic timer_strobe;
  logic decision_slot;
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
      .frame_strobe_q    (timer_strobe),
      .shadow_table      (shadow_table),
      .shadow_path_enable(shadow_path_enable),
      .commit_armed      (commit_armed),
      .builds_busy       (builds_busy),
      .decision_slot     (decision_slot),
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

  // The timer sees the port strobe a cycle late, so a bench drives the port
  // one cycle ahead and steps its timer model on this copy of the register
  logic block_strobe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) block_strobe <= 1'b0;
    else block_strobe <= frame_strobe;
  end

  // Strobe register and decision slot of this cycle against the model's
  // boundary and sync before it steps. Empty when both agree.
  function automatic string timer_slot_error(bit model_boundary, bit model_sync);
    bit slot;
    string message;
    slot = model_boundary || (!model_sync && block_strobe);
    message = "";
    if (timer_strobe !== block_strobe) begin
      message = $sformatf("strobe register %b, expected %b", timer_strobe, block_strobe);
    end else if (decision_slot !== slot) begin
      message = $sformatf("decision_slot %b, model boundary %b sync %b strobe %b", decision_slot,
                          model_boundary, model_sync, block_strobe);
    end
    return message;
  endfunction
