// Direct-learning loop of the adaptation engine.
// Paths are visited in round robin. A visit first settles the path's own
// housekeeping (identity load, structure remap, software set, lost bank), then
// captures, aligns and correlates, judges the active set by its NMSE and
// either rolls back, reloads the identity or solves and commits c + mu * dc.
// dr_loop_visit sequences the visits, dr_loop_judge keeps the NMSE and G_ref
// records, dr_loop_paths picks the path and dr_loop_sets owns the sets.
module dr_loop
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type dpd_req_t = dr_dpd_req_t,
    parameter type dpd_rsp_t = dr_dpd_rsp_t,
    localparam int unsigned P = CFG.paths
) (
    input logic clk,
    input logic rst_n,

    input dr_adapt_cfg_t cfg,

    input  logic         cmd_valid,
    output logic         cmd_ready,
    input  dr_loop_cmd_t cmd,

    output dr_adapt_status_t status,

    input dr_path_cfg_t   [P-1:0]                path_cfg,
    input dr_dpd_status_t [P-1:0]                dpd_status,
    input logic           [P-1:0]                protect,
    input logic           [P-1:0]                gain_change,
    input logic           [P-1:0][DR_GAIN_W-1:0] gain_prev,

    output logic [DR_PATH_W-1:0] obs_select,
    output logic                 obs_select_valid,

    output logic        cap_req_valid,
    input  logic        cap_req_ready,
    output dr_cap_req_t cap_req,
    input  logic        cap_rsp_valid,
    output logic        cap_rsp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dr_cap_rsp_t cap_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic          align_req_valid,
    input  logic          align_req_ready,
    output dr_align_req_t align_req,
    input  logic          align_rsp_valid,
    output logic          align_rsp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dr_align_rsp_t align_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic         corr_req_valid,
    input  logic         corr_req_ready,
    output dr_corr_req_t corr_req,
    input  logic         corr_rsp_valid,
    output logic         corr_rsp_ready,
    input  dr_corr_rsp_t corr_rsp,

    output logic                 run_valid,
    input  logic                 run_ready,
    output dr_solve_req_t        run_req,
    input  logic                 solve_rsp_valid,
    output logic                 solve_rsp_ready,
    input  dr_solve_rsp_t        solve_rsp,
    input  logic          [31:0] solve_cycles,

    output logic      root_valid,
    output dr_float_t root_value,
    input  logic      root_done,
    input  dr_float_t root_inverse,

    output logic     [P-1:0] dpd_req_valid,
    input  logic     [P-1:0] dpd_req_ready,
    output dpd_req_t         dpd_req,
    input  logic     [P-1:0] dpd_rsp_valid,
    input  dpd_rsp_t [P-1:0] dpd_rsp,
    output logic     [P-1:0] dpd_lock
);

  typedef logic [DR_PATH_W-1:0] path_t;

  path_t current;
  logic [P-1:0] current_select;

  // Commands
  logic cmd_take;
  logic rescaling;

  assign cmd_take = cmd_valid && cmd_ready && (32'(cmd.path) < P);

  // Path bookkeeping
  logic idle;
  logic [P-1:0] converged;
  logic [P-1:0] newer;
  logic [P-1:0] visit_allowed;
  logic [P-1:0] need_identity;
  logic [P-1:0] apply_pending;
  logic [P-1:0][DR_GAIN_W-1:0] rescale_gain;
  logic [P-1:0] rescale_pending;
  logic next_found;
  path_t next_path;
  logic trip_found;
  path_t trip_path;
  logic rescale_found;
  path_t rescale_path;
  logic identity_taken;
  logic apply_taken;
  logic trip_taken;
  logic rescale_taken;
  logic visit_end;
  path_t taken_path;

  always_comb begin
    rescale_taken = idle && rescale_found;
    trip_taken = idle && !rescale_found && trip_found;
    taken_path = current;
    if (idle) begin
      taken_path = rescale_found ? rescale_path : trip_path;
    end
  end

  dr_loop_paths #(
      .CFG(CFG)
  ) u_paths (
      .clk            (clk),
      .rst_n          (rst_n),
      .loop_enable    (cfg.loop_enable),
      .path_enable    (cfg.path_enable),
      .track_interval (cfg.track_interval),
      .path_cfg       (path_cfg),
      .dpd_status     (dpd_status),
      .protect        (protect),
      .gain_change    (gain_change),
      .gain_prev      (gain_prev),
      .converged      (converged),
      .newer          (newer),
      .apply_request  (cmd_take && cmd.op == DR_LOOP_CMD_APPLY),
      .ref_gain_write (cmd_take && cmd.op == DR_LOOP_CMD_REF_GAIN),
      .command_path   (cmd.path),
      .visit_end      (visit_end),
      .identity_taken (identity_taken),
      .apply_taken    (apply_taken),
      .trip_taken     (trip_taken),
      .rescale_taken  (rescale_taken),
      .taken_path     (taken_path),
      .visit_allowed  (visit_allowed),
      .need_identity  (need_identity),
      .apply_pending  (apply_pending),
      .rescale_gain   (rescale_gain),
      .rescale_pending(rescale_pending),
      .next_found     (next_found),
      .next_path      (next_path),
      .trip_found     (trip_found),
      .trip_path      (trip_path),
      .rescale_found  (rescale_found),
      .rescale_path   (rescale_path)
  );

  // Coefficient sets, regeneration and actuator writes
  logic sets_valid;
  logic sets_ready;
  dr_loop_set_op_e sets_op;
  dr_float_t sets_step;
  logic sets_done;
  logic sets_refused;
  logic sets_fresh;
  logic sets_busy;
  logic [P-1:0] identity_set;
  logic [P-1:0] good_valid;
  logic [P-1:0] committed_bank;
  dr_corr_req_t [P-1:0] basis;
  logic dc_write;
  logic scalar_start;
  dr_cfloat_t scalar_a;
  dr_cfloat_t scalar_b;
  logic scalar_done;
  dr_cfloat_t scalar_result;

  dr_loop_sets #(
      .CFG      (CFG),
      .dpd_req_t(dpd_req_t),
      .dpd_rsp_t(dpd_rsp_t)
  ) u_sets (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_basis     (cfg.basis),
      .need_identity (need_identity),
      .apply_pending (apply_pending),
      .identity_taken(identity_taken),
      .apply_taken   (apply_taken),
      .request_valid (sets_valid),
      .request_ready (sets_ready),
      .request_op    (sets_op),
      .request_path  (current),
      .request_select(current_select),
      .request_step  (sets_step),
      .done          (sets_done),
      .refused       (sets_refused),
      .fresh         (sets_fresh),
      .newer         (newer),
      .identity_set  (identity_set),
      .good_valid    (good_valid),
      .committed_bank(committed_bank),
      .basis         (basis),
      .coeff_write   (cmd_take && cmd.op == DR_LOOP_CMD_COEFF),
      .coeff_path    (cmd.path),
      .coeff_index   (cmd.index),
      .coeff_value   (cmd.value),
      .dc_write      (dc_write),
      .dc_index      (solve_rsp.index),
      .dc_value      (solve_rsp.value),
      .scalar_valid  (scalar_start),
      .scalar_a      (scalar_a),
      .scalar_b      (scalar_b),
      .scalar_done   (scalar_done),
      .scalar_result (scalar_result),
      .dpd_status    (dpd_status),
      .dpd_req_valid (dpd_req_valid),
      .dpd_req_ready (dpd_req_ready),
      .dpd_req       (dpd_req),
      .dpd_rsp_valid (dpd_rsp_valid),
      .dpd_rsp       (dpd_rsp),
      .dpd_lock      (dpd_lock),
      .busy          (sets_busy)
  );

  // A software coefficient write must not meet a build on the RAM write port
  assign cmd_ready = !sets_busy && !sets_valid && !rescaling;

  // Judgement and records
  dr_float_t nmse_margin;
  dr_float_t nmse_ceiling;
  dr_float_t nmse_target;
  logic [7:0] converge_count;
  logic align_take;
  logic measure_start;
  logic measuring;
  logic judging;
  logic [DR_ENERGY_W-1:0] error_energy;
  logic [DR_ENERGY_W-1:0] reference_energy;
  logic measure_done;
  logic rescale_done;
  logic diverged;
  logic reload;
  logic converge_event;
  dr_float_t nmse[P];
  dr_float_t ref_gain[P];
  dr_float_t ref_gain_current;

  dr_loop_judge #(
      .CFG(CFG)
  ) u_judge (
      .clk             (clk),
      .rst_n           (rst_n),
      .current_select  (current_select),
      .nmse_margin     (nmse_margin),
      .nmse_ceiling    (nmse_ceiling),
      .nmse_target     (nmse_target),
      .converge_count  (converge_count),
      .newer           (newer),
      .identity_set    (identity_set),
      .ref_gain_write  (cmd_take && cmd.op == DR_LOOP_CMD_REF_GAIN),
      .ref_gain_path   (cmd.path),
      .ref_gain_value  (cmd.value.re),
      .fresh           (sets_fresh),
      .trip_taken      (trip_taken),
      .trip_path       (trip_path),
      .align_take      (align_take),
      .align_magnitude (align_rsp.magnitude),
      .rescale_taken   (rescale_taken),
      .rescale_path    (rescale_path),
      .rescale_target  (path_cfg[rescale_path].txout.gain),
      .rescale_gain    (rescale_gain),
      .rescaling       (rescaling),
      .rescale_done    (rescale_done),
      .measure_start   (measure_start),
      .error_energy    (error_energy),
      .reference_energy(reference_energy),
      .measuring       (measuring),
      .measure_done    (measure_done),
      .judging         (judging),
      .diverged        (diverged),
      .reload          (reload),
      .converge_event  (converge_event),
      .converged       (converged),
      .nmse            (nmse),
      .ref_gain        (ref_gain),
      .ref_gain_current(ref_gain_current),
      .scalar_start    (scalar_start),
      .scalar_a        (scalar_a),
      .scalar_b        (scalar_b),
      .scalar_done     (scalar_done),
      .scalar_result   (scalar_result),
      .root_valid      (root_valid),
      .root_value      (root_value),
      .root_done       (root_done),
      .root_inverse    (root_inverse)
  );

  // Words of the current path, selected one-hot
  logic gain_pending;
  dr_corr_req_t corr_basis;

  always_comb begin
    gain_pending = |(rescale_pending & current_select);
    corr_basis   = '0;
    for (int p = 0; p < P; p++) begin
      if (current_select[p]) begin
        corr_basis |= basis[p];
      end
    end
  end

  // Visits
  logic busy;
  dr_adapt_phase_e phase;
  logic [31:0] iter_cycles;
  dr_cap_status_e last_reject;
  path_t last_reject_path;
  dr_adapt_event_t event_pulse;
  path_t event_path;

  dr_loop_visit #(
      .CFG(CFG)
  ) u_visit (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .next_found      (next_found),
      .next_path       (next_path),
      .trip_found      (trip_found),
      .trip_path       (trip_path),
      .rescale_found   (rescale_found),
      .rescale_path    (rescale_path),
      .visit_allowed   (visit_allowed),
      .gain_pending    (gain_pending),
      .idle            (idle),
      .visit_end       (visit_end),
      .rescaling       (rescaling),
      .current         (current),
      .current_select  (current_select),
      .sets_valid      (sets_valid),
      .sets_ready      (sets_ready),
      .sets_op         (sets_op),
      .sets_done       (sets_done),
      .sets_refused    (sets_refused),
      .newer           (newer),
      .committed_bank  (committed_bank),
      .step            (sets_step),
      .nmse_margin     (nmse_margin),
      .nmse_ceiling    (nmse_ceiling),
      .nmse_target     (nmse_target),
      .converge_count  (converge_count),
      .align_take      (align_take),
      .measure_start   (measure_start),
      .measuring       (measuring),
      .judging         (judging),
      .error_energy    (error_energy),
      .reference_energy(reference_energy),
      .measure_done    (measure_done),
      .rescale_done    (rescale_done),
      .diverged        (diverged),
      .reload          (reload),
      .converge_event  (converge_event),
      .ref_gain_current(ref_gain_current),
      .obs_select      (obs_select),
      .obs_select_valid(obs_select_valid),
      .cap_req_valid   (cap_req_valid),
      .cap_req_ready   (cap_req_ready),
      .cap_req         (cap_req),
      .cap_rsp_valid   (cap_rsp_valid),
      .cap_rsp_ready   (cap_rsp_ready),
      .cap_rsp         (cap_rsp),
      .align_req_valid (align_req_valid),
      .align_req_ready (align_req_ready),
      .align_req       (align_req),
      .align_rsp_valid (align_rsp_valid),
      .align_rsp_ready (align_rsp_ready),
      .align_rsp       (align_rsp),
      .corr_req_valid  (corr_req_valid),
      .corr_req_ready  (corr_req_ready),
      .corr_basis      (corr_basis),
      .corr_req        (corr_req),
      .corr_rsp_valid  (corr_rsp_valid),
      .corr_rsp_ready  (corr_rsp_ready),
      .corr_rsp        (corr_rsp),
      .run_valid       (run_valid),
      .run_ready       (run_ready),
      .run_req         (run_req),
      .solve_rsp_valid (solve_rsp_valid),
      .solve_rsp_ready (solve_rsp_ready),
      .solve_rsp       (solve_rsp),
      .dc_write        (dc_write),
      .busy            (busy),
      .phase           (phase),
      .iter_cycles     (iter_cycles),
      .last_reject     (last_reject),
      .last_reject_path(last_reject_path),
      .event_pulse     (event_pulse),
      .event_path      (event_path)
  );

  // The solve time is registered here, so that no input of ours reaches
  // status. SOLVE_CYCLES therefore follows dr_solve one cycle later.
  logic [31:0] solve_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_cycles_q <= '0;
    end else begin
      solve_cycles_q <= solve_cycles;
    end
  end

  // Status
  always_comb begin
    status.busy = busy;
    status.path = current;
    status.phase = phase;
    status.converged = '0;
    status.good_valid = '0;
    status.newer = '0;
    status.nmse = '0;
    status.ref_gain = '0;
    for (int p = 0; p < P; p++) begin
      status.converged[p] = converged[p];
      status.good_valid[p] = good_valid[p];
      status.newer[p] = newer[p];
      status.nmse[p] = nmse[p];
      status.ref_gain[p] = ref_gain[p];
    end
    status.solve_cycles = solve_cycles_q;
    status.iter_cycles = iter_cycles;
    status.last_reject = last_reject;
    status.last_reject_path = last_reject_path;
    status.event_pulse = event_pulse;
    status.event_path = event_path;
  end

`ifndef SYNTHESIS
  a_visit_start_gain :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle && !rescale_found && !trip_found && next_found |-> path_cfg[next_path].txout.gain != '0);

  a_taken_path_visited :
  assert property (@(posedge clk) disable iff (!rst_n)
      rescale_taken || trip_taken |=> current == $past(
      taken_path
  ));
`endif

endmodule
