// Direct-learning sequencer of the adaptation engine.
// Paths are visited in round robin. A visit first settles the path's own
// housekeeping (identity load, structure remap, software set, lost bank), then
// captures, aligns and correlates, judges the active set by its NMSE and
// either rolls back, reloads the identity or solves and commits c + mu * dc.
// Coefficient sets, LUT regeneration and actuator writes live in dr_loop_regen.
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

  localparam int unsigned RUN_W = 8;
  localparam dr_float_t FLOAT_MAX = '{sign: 1'b0, exponent: '1, fraction: '1};

  typedef logic [DR_PATH_W-1:0] path_t;

  typedef enum logic [3:0] {
    S_IDLE,
    S_HOUSE,
    S_SETTLE,
    S_ARM,
    S_CAPTURE,
    S_ALIGN,
    S_ALIGN_WAIT,
    S_CORR,
    S_CORR_WAIT,
    S_NMSE,
    S_JUDGE,
    S_RUN,
    S_SOLVE,
    S_SETS,
    S_DONE,
    S_GAIN
  } state_e;

  // Both operands are non-negative here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic float_below(dr_float_t a, dr_float_t b);
    float_below = {a.exponent, a.fraction} < {b.exponent, b.fraction};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  state_e state;
  path_t current;

  // Judgement state per path
  logic [P-1:0] newer;
  logic [P-1:0] rescaled;
  logic [P-1:0] converged;
  logic [RUN_W-1:0] below_run[P];
  dr_float_t nmse[P];
  dr_float_t good_nmse[P];
  dr_float_t ref_gain[P];

  // Commands
  logic cmd_take;
  logic rescale_busy;

  assign rescale_busy = (state == S_GAIN);
  assign cmd_take = cmd_valid && cmd_ready && (32'(cmd.path) < P);

  // Path bookkeeping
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
    rescale_taken = (state == S_IDLE) && rescale_found;
    trip_taken = (state == S_IDLE) && !rescale_found && trip_found;
    visit_end = (state == S_DONE);
    taken_path = current;
    if (state == S_IDLE) begin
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

  // Settings taken at the first arm of a visit
  typedef struct packed {
    dr_float_t                  step;
    dr_float_t                  rho;
    dr_float_t                  pivot_floor;
    dr_float_t                  nmse_margin;
    dr_float_t                  nmse_ceiling;
    dr_float_t                  nmse_target;
    logic [DR_CAP_LEN_W-1:0]    cap_length_log2;
    logic [DR_TIME_W-1:0]       cap_trigger;
    logic [DR_LOOP_DELAY_W-1:0] cap_loop_delay;
    logic [DR_POWER_W-1:0]      cap_power_floor;
    logic [3:0]                 cap_retries;
    logic [7:0]                 converge_count;
  } snapshot_t;

  snapshot_t snap;

  // Ratios on the regeneration MAC
  logic ratio_start;
  logic ratio_gain;
  logic ratio_busy;
  logic ratio_done;
  dr_float_t ratio;
  dr_float_t ratio_product;
  logic scalar_start;
  dr_cfloat_t scalar_a;
  dr_cfloat_t scalar_b;
  logic scalar_done;
  dr_cfloat_t scalar_result;
  dr_corr_rsp_t corr_result;
  logic [DR_GAIN_W-1:0] gain_new;

  dr_loop_ratio u_ratio (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (ratio_start),
      .scale_ratio  (ratio_gain),
      .numerator    (ratio_gain ? DR_ENERGY_W'(rescale_gain[current]) : corr_result.error_energy),
      .denominator  (ratio_gain ? DR_ENERGY_W'(gain_new) : corr_result.reference_energy),
      .scale        (ratio_gain ? ref_gain[current] : good_nmse[current]),
      .factor       (snap.nmse_margin),
      .busy         (ratio_busy),
      .done         (ratio_done),
      .ratio        (ratio),
      .product      (ratio_product),
      .scalar_valid (scalar_start),
      .scalar_a     (scalar_a),
      .scalar_b     (scalar_b),
      .scalar_done  (scalar_done),
      .scalar_result(scalar_result),
      .root_start   (root_valid),
      .root_in      (root_value),
      .root_done    (root_done),
      .root_out     (root_inverse)
  );

  // Coefficient sets, regeneration and actuator writes
  logic sets_valid;
  logic sets_ready;
  dr_loop_set_op_e sets_op;
  logic sets_done;
  logic sets_refused;
  logic sets_fresh;
  logic sets_busy;
  logic sets_return_idle;
  logic [P-1:0] identity_set;
  logic [P-1:0] good_valid;
  logic [P-1:0] committed_bank;
  dr_corr_req_t [P-1:0] basis;
  logic dc_write;

  dr_loop_sets #(
      .CFG      (CFG),
      .dpd_req_t(dpd_req_t),
      .dpd_rsp_t(dpd_rsp_t)
  ) u_sets (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_basis     (cfg.basis),
      .visit_allowed (visit_allowed),
      .need_identity (need_identity),
      .apply_pending (apply_pending),
      .identity_taken(identity_taken),
      .apply_taken   (apply_taken),
      .request_valid (sets_valid),
      .request_ready (sets_ready),
      .request_op    (sets_op),
      .request_path  (current),
      .request_step  (snap.step),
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
  assign cmd_ready = !sets_busy && !sets_valid && !rescale_busy;

  // Handshakes
  assign cap_rsp_ready = (state == S_CAPTURE);
  assign align_rsp_ready = (state == S_ALIGN_WAIT);
  assign corr_rsp_ready = (state == S_CORR_WAIT);
  assign solve_rsp_ready = (state == S_SOLVE);
  assign dc_write = solve_rsp_valid && solve_rsp_ready && !solve_rsp.failed;

  // While a rescale of the path waits we arm no capture and use no response,
  // because a capture after a gain commit would be judged against the old
  // G_ref and look diverged. The visit ends and the idle point rescales.
  logic gain_pending;

  assign gain_pending = rescale_pending[current];

  // Sequencer working registers
  logic [15:0] settle_count;
  logic [3:0] attempts;
  logic [31:0] iter_count;
  logic iter_running;
  logic solve_bad;
  dr_float_t measured;
  dr_float_t limit;
  dr_adapt_event_t event_next;
  path_t event_path_next;
  logic [31:0] iter_cycles;
  dr_cap_status_e last_reject;
  path_t last_reject_path;
  dr_adapt_event_t event_pulse;
  path_t event_path;

  // Judgement of the active set from the capture's NMSE
  logic judged_newer;
  logic above_ceiling;
  logic within_margin;
  logic below_target;
  logic diverged;
  logic reload;
  logic [RUN_W-1:0] run_next;
  logic [RUN_W-1:0] run_needed;

  always_comb begin
    // NMSE records from before a gain change do not hold at the new gain, so
    // the first judgement after a rescale never rolls back
    judged_newer = newer[current] && !rescaled[current];
    above_ceiling = !float_below(measured, snap.nmse_ceiling);
    within_margin = !float_below(limit, measured);
    below_target = float_below(measured, snap.nmse_target);
    // Accept a set below the target whatever the margin says, because the
    // NMSE spread between captures near the noise floor exceeds the margin.
    diverged = judged_newer && ((!within_margin && !below_target) || above_ceiling);
    reload = !judged_newer && above_ceiling && !identity_set[current];
    run_next = (below_run[current] == '1) ? below_run[current] : below_run[current] + RUN_W'(1);
    run_needed = (snap.converge_count == '0) ? RUN_W'(1) : snap.converge_count;
  end

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      current <= '0;
      converged <= '0;
      rescaled <= '0;
      for (int p = 0; p < P; p++) begin
        below_run[p] <= '0;
        nmse[p] <= '0;
        good_nmse[p] <= FLOAT_MAX;
        ref_gain[p] <= '0;
      end
      snap <= '0;
      settle_count <= '0;
      attempts <= '0;
      iter_count <= '0;
      iter_running <= 1'b0;
      solve_bad <= 1'b0;
      corr_result <= '0;
      measured <= '0;
      limit <= '0;
      gain_new <= '0;
      ratio_start <= 1'b0;
      ratio_gain <= 1'b0;
      sets_valid <= 1'b0;
      sets_op <= DR_LOOP_SET_HOUSE;
      sets_return_idle <= 1'b0;
      cap_req_valid <= 1'b0;
      align_req_valid <= 1'b0;
      corr_req_valid <= 1'b0;
      run_valid <= 1'b0;
      obs_select <= '0;
      obs_select_valid <= 1'b0;
      iter_cycles <= '0;
      last_reject <= DR_CAP_OK;
      last_reject_path <= '0;
      event_pulse <= '0;
      event_path <= '0;
    end else begin
      event_pulse <= event_next;
      event_path  <= event_path_next;
      ratio_start <= 1'b0;
      sets_valid  <= 1'b0;

      // Commands
      if (cmd_take && cmd.op == DR_LOOP_CMD_REF_GAIN) begin
        ref_gain[cmd.path] <= cmd.value.re;
      end
      if (iter_running) begin
        iter_count <= iter_count + 32'd1;
      end

      // A fresh identity or software set starts its judgement over
      if (sets_fresh) begin
        good_nmse[current] <= FLOAT_MAX;
        converged[current] <= 1'b0;
        below_run[current] <= '0;
      end

      unique case (state)
        S_IDLE: begin
          iter_running <= 1'b0;
          sets_return_idle <= 1'b0;
          if (!cfg.loop_enable) begin
            obs_select_valid <= 1'b0;
          end
          if (rescale_found) begin
            current <= rescale_path;
            rescaled[rescale_path] <= 1'b1;
            gain_new <= path_cfg[rescale_path].txout.gain;
            state <= S_GAIN;
          end else if (trip_found) begin
            current <= trip_path;
            if (newer[trip_path]) begin
              converged[trip_path] <= 1'b0;
              below_run[trip_path] <= '0;
              sets_valid <= 1'b1;
              sets_op <= DR_LOOP_SET_ROLLBACK;
              sets_return_idle <= 1'b1;
              state <= S_SETS;
            end
          end else if (next_found) begin
            current <= next_path;
            sets_valid <= 1'b1;
            sets_op <= DR_LOOP_SET_HOUSE;
            state <= S_HOUSE;
          end
        end

        S_HOUSE: begin
          if (sets_done) begin
            if (sets_refused) begin
              state <= S_DONE;
            end else begin
              settle_count <= cfg.switch_settle;
              obs_select <= current;
              obs_select_valid <= 1'b1;
              attempts <= '0;
              snap.step <= cfg.step;
              snap.rho <= cfg.rho;
              snap.pivot_floor <= cfg.pivot_floor;
              snap.nmse_margin <= cfg.nmse_margin;
              snap.nmse_ceiling <= cfg.nmse_ceiling;
              snap.nmse_target <= cfg.nmse_target;
              snap.cap_length_log2 <= cfg.cap_length_log2;
              snap.cap_trigger <= cfg.cap_trigger;
              snap.cap_loop_delay <= cfg.cap_loop_delay;
              snap.cap_power_floor <= cfg.cap_power_floor;
              snap.cap_retries <= cfg.cap_retries;
              snap.converge_count <= cfg.converge_count;
              state <= S_SETTLE;
            end
          end
        end

        S_SETTLE: begin
          if (settle_count == '0 && gain_pending) begin
            state <= S_DONE;
          end else if (settle_count == '0) begin
            cap_req_valid <= 1'b1;
            state <= S_ARM;
          end else begin
            settle_count <= settle_count - 16'd1;
          end
        end

        S_ARM: begin
          if (cap_req_ready) begin
            cap_req_valid <= 1'b0;
            state <= S_CAPTURE;
          end
        end

        S_CAPTURE: begin
          if (cap_rsp_valid) begin
            if (cap_rsp.status != DR_CAP_OK) begin
              last_reject <= cap_rsp.status;
              last_reject_path <= current;
            end
            if (gain_pending) begin
              state <= S_DONE;
            end else if (cap_rsp.status != DR_CAP_OK) begin
              if (attempts < snap.cap_retries) begin
                attempts <= attempts + 4'd1;
                cap_req_valid <= 1'b1;
                state <= S_ARM;
              end else begin
                state <= S_DONE;
              end
            end else if (cap_rsp.bank != committed_bank[current]) begin
              // Software swapped banks: housekeeping reloads the set next visit
              state <= S_DONE;
            end else begin
              iter_count <= '0;
              iter_running <= 1'b1;
              align_req_valid <= 1'b1;
              state <= S_ALIGN;
            end
          end
        end

        S_ALIGN: begin
          if (align_req_ready) begin
            align_req_valid <= 1'b0;
            state <= S_ALIGN_WAIT;
          end
        end

        S_ALIGN_WAIT: begin
          if (align_rsp_valid) begin
            if (align_rsp.failed) begin
              state <= S_DONE;
            end else begin
              if (ref_gain[current] == '0 && !(cmd_take && cmd.op == DR_LOOP_CMD_REF_GAIN
                  && cmd.path == current)) begin
                ref_gain[current] <= align_rsp.magnitude;
              end
              corr_req_valid <= 1'b1;
              state <= S_CORR;
            end
          end
        end

        S_CORR: begin
          if (corr_req_ready) begin
            corr_req_valid <= 1'b0;
            state <= S_CORR_WAIT;
          end
        end

        S_CORR_WAIT: begin
          if (corr_rsp_valid) begin
            corr_result <= corr_rsp;
            ratio_start <= 1'b1;
            ratio_gain <= 1'b0;
            state <= S_NMSE;
          end
        end

        S_NMSE: begin
          if (ratio_done) begin
            measured <= ratio;
            limit <= ratio_product;
            state <= S_JUDGE;
          end
        end

        S_JUDGE: begin
          nmse[current] <= measured;
          rescaled[current] <= 1'b0;
          sets_valid <= 1'b1;
          if (diverged) begin
            converged[current] <= 1'b0;
            below_run[current] <= '0;
            sets_op <= DR_LOOP_SET_ROLLBACK;
            state <= S_SETS;
          end else if (reload) begin
            good_nmse[current] <= measured;
            converged[current] <= 1'b0;
            below_run[current] <= '0;
            sets_op <= DR_LOOP_SET_IDENTITY;
            state <= S_SETS;
          end else begin
            good_nmse[current] <= measured;
            below_run[current] <= below_target ? run_next : '0;
            if (!below_target) begin
              converged[current] <= 1'b0;
            end else if (run_next >= run_needed) begin
              converged[current] <= 1'b1;
            end
            sets_op <= DR_LOOP_SET_ACCEPT;
            if (corr_result.size == '0) begin
              state <= S_SETS;
            end else begin
              run_valid <= 1'b1;
              state <= S_RUN;
            end
          end
        end

        S_RUN: begin
          solve_bad <= 1'b0;
          if (run_ready) begin
            run_valid <= 1'b0;
            state <= S_SOLVE;
          end
        end

        S_SOLVE: begin
          if (solve_rsp_valid) begin
            if (solve_rsp.failed || solve_rsp.overflow) begin
              solve_bad <= 1'b1;
            end
            if (solve_rsp.failed || (solve_rsp.last && (solve_bad || solve_rsp.overflow))) begin
              state <= S_DONE;
            end else if (solve_rsp.last) begin
              if (visit_allowed[current]) begin
                sets_valid <= 1'b1;
                sets_op <= DR_LOOP_SET_UPDATE;
                state <= S_SETS;
              end else begin
                state <= S_DONE;
              end
            end
          end
        end

        S_SETS: begin
          if (sets_done) begin
            if (sets_op == DR_LOOP_SET_UPDATE) begin
              iter_running <= 1'b0;
              if (!sets_refused) begin
                iter_cycles <= iter_count;
              end
            end
            state <= sets_return_idle ? S_IDLE : S_DONE;
          end
        end

        S_DONE: begin
          state <= S_IDLE;
        end

        // G_ref times old gain over new gain. A G_ref held at a zero old gain
        // was written by software for the new gain, so it is kept.
        S_GAIN: begin
          if (rescale_gain[current] == '0) begin
            state <= S_IDLE;
          end else if (gain_new == '0) begin
            ref_gain[current] <= '0;
            state <= S_IDLE;
          end else if (!ratio_busy && !ratio_done && !ratio_start) begin
            ratio_start <= 1'b1;
            ratio_gain  <= 1'b1;
          end else if (ratio_done) begin
            ref_gain[current] <= ratio_product;
            state <= S_IDLE;
          end
        end

        default: state <= S_IDLE;
      endcase
    end
  end

  // Events of the current path
  always_comb begin
    event_next = '0;
    event_path_next = current;
    if (state == S_CAPTURE && cap_rsp_valid && cap_rsp.status != DR_CAP_OK) begin
      event_next.cap_rejected = 1'b1;
      event_next.retries_exhausted = (attempts >= snap.cap_retries) && !gain_pending;
    end
    if (state == S_JUDGE) begin
      if (diverged) begin
        event_next.diverged = 1'b1;
        event_next.rolled_back = 1'b1;
      end else if (reload) begin
        event_next.identity_reload = 1'b1;
      end else begin
        event_next.converged = below_target && (run_next >= run_needed) && !converged[current];
      end
    end
    if (state == S_IDLE && !rescale_found && trip_found && newer[trip_path]) begin
      event_path_next = trip_path;
      event_next.diverged = 1'b1;
      event_next.rolled_back = 1'b1;
    end
    if (state == S_SOLVE && solve_rsp_valid && (solve_rsp.failed
        || (solve_rsp.last && (solve_bad || solve_rsp.overflow)))) begin
      event_next.solve_failed = 1'b1;
    end
    if (state == S_SETS && sets_done && sets_op == DR_LOOP_SET_UPDATE && !sets_refused) begin
      event_next.iter_done = 1'b1;
    end
  end

  // Requests to the other units
  always_comb begin
    cap_req = '0;
    cap_req.path = current;
    cap_req.length_log2 = snap.cap_length_log2;
    cap_req.trigger_offset = snap.cap_trigger;
    cap_req.loop_delay = snap.cap_loop_delay;
    cap_req.power_floor = snap.cap_power_floor;

    align_req = '0;
    align_req.length_log2 = snap.cap_length_log2;
    align_req.ref_gain = ref_gain[current];

    corr_req = basis[current];

    run_req = '0;
    run_req.op = DR_SOLVE_RUN;
    run_req.size = corr_result.size;
    run_req.matrix_exp = corr_result.matrix_exp;
    run_req.vector_exp = corr_result.vector_exp;
    run_req.rho = snap.rho;
    run_req.pivot_floor = snap.pivot_floor;
  end

  // Status
  always_comb begin
    status.busy = !(state inside {S_IDLE, S_GAIN});
    status.path = current;
    unique case (state)
      S_IDLE, S_DONE, S_GAIN: status.phase = DR_PHASE_IDLE;
      S_HOUSE, S_SETTLE: status.phase = DR_PHASE_SETTLE;
      S_ARM, S_CAPTURE: status.phase = DR_PHASE_CAPTURE;
      S_ALIGN, S_ALIGN_WAIT: status.phase = DR_PHASE_ALIGN;
      S_CORR, S_CORR_WAIT: status.phase = DR_PHASE_CORRELATE;
      S_RUN, S_SOLVE: status.phase = DR_PHASE_SOLVE;
      default: status.phase = DR_PHASE_UPDATE;
    endcase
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
    status.solve_cycles = solve_cycles;
    status.iter_cycles = iter_cycles;
    status.last_reject = last_reject;
    status.last_reject_path = last_reject_path;
    status.event_pulse = event_pulse;
    status.event_path = event_path;
  end

`ifndef SYNTHESIS
  a_cap_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_req_valid && !cap_req_ready |=> cap_req_valid && $stable(
      cap_req
  ));

  a_align_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      align_req_valid && !align_req_ready |=> align_req_valid && $stable(
      align_req
  ));

  a_corr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_req_valid && !corr_req_ready |=> corr_req_valid && $stable(
      corr_req
  ));

  a_run_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_valid && !run_ready |=> run_valid && $stable(
      run_req
  ));

  a_one_unit_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cap_req_valid, align_req_valid, corr_req_valid, run_valid}
  ));

  a_settle_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_req_valid |-> obs_select_valid && obs_select == current);

  a_sets_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sets_valid |-> sets_ready);

  a_update_after_solve :
  assert property (@(posedge clk) disable iff (!rst_n)
      sets_valid && sets_op == DR_LOOP_SET_UPDATE |-> $past(
      state == S_SOLVE && solve_rsp_valid && solve_rsp.last && !solve_bad
  ));

  a_no_capture_used_while_rescale :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_rsp_valid && cap_rsp_ready && gain_pending |=> state == S_DONE && !cap_req_valid
      && !align_req_valid);

  a_events_one_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_pulse.rolled_back == event_pulse.diverged);
`endif

endmodule
