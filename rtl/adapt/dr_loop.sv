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

    output logic     [P-1:0] dpd_req_valid,
    input  logic     [P-1:0] dpd_req_ready,
    output dpd_req_t         dpd_req,
    input  logic     [P-1:0] dpd_rsp_valid,
    input  dpd_rsp_t [P-1:0] dpd_rsp,
    output logic     [P-1:0] dpd_lock
);

  localparam int unsigned SOFT_SLOT = DR_LOOP_SLOTS - 1;
  localparam int unsigned WIDE_W = DR_ENERGY_W;
  localparam int unsigned LZ_W = $clog2(WIDE_W + 1);
  localparam int unsigned RUN_W = 8;
  localparam dr_float_t FLOAT_MAX = '{sign: 1'b0, exponent: '1, fraction: '1};

  typedef logic [DR_LOOP_SLOT_W-1:0] slot_t;
  typedef logic [DR_PATH_W-1:0] path_t;

  typedef enum logic [4:0] {
    S_IDLE,
    S_HOUSE,
    S_SETTLE,
    S_ARM,
    S_CAPTURE,
    S_ALIGN,
    S_ALIGN_WAIT,
    S_CORR,
    S_CORR_WAIT,
    S_NMSE_REF,
    S_NMSE_ERR,
    S_NMSE_ROOT,
    S_NMSE_SQUARE,
    S_NMSE_RATIO,
    S_NMSE_LIMIT,
    S_JUDGE,
    S_RUN,
    S_SOLVE,
    S_UPDATE,
    S_JOB,
    S_DONE,
    S_GAIN_NEW,
    S_GAIN_OLD,
    S_GAIN_ROOT,
    S_GAIN_SQUARE,
    S_GAIN_RATIO,
    S_GAIN_APPLY
  } state_e;

  // What a job is for, which decides the step after it
  typedef enum logic [2:0] {
    J_IDENTITY,
    J_REMAP,
    J_REMAP_GOOD,
    J_APPLY,
    J_UPDATE,
    J_LOAD,
    J_LOAD_UPDATE
  } job_kind_e;

  // Where a finished load returns to
  typedef enum logic [1:0] {
    R_HOUSE,
    R_DONE,
    R_IDLE
  } return_e;

  // Both operands are non-negative here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic float_below(dr_float_t a, dr_float_t b);
    float_below = {a.exponent, a.fraction} < {b.exponent, b.fraction};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Branches past CFG.branches and the fields of disabled branches are cleared,
  // so that only a change that matters to the actuator counts as a new structure
  function automatic dr_corr_req_t clean_basis(dr_corr_req_t basis);
    clean_basis = basis;
    for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
      if (k >= CFG.branches || !basis.structure.enable[k]) begin
        clean_basis.structure.enable[k] = 1'b0;
        clean_basis.structure.sample_delay[k] = '0;
        clean_basis.structure.bin_delay[k] = '0;
        clean_basis.order[k] = '0;
      end
    end
  endfunction

  function automatic slot_t spare_slot(slot_t active, slot_t good);
    spare_slot = 2'd2;
    for (int s = 2; s >= 0; s--) begin
      if (slot_t'(s) != active && slot_t'(s) != good) begin
        spare_slot = slot_t'(s);
      end
    end
  endfunction

  state_e state;
  path_t current;
  path_t last_visit;

  // Per-path state
  slot_t active_slot[P];
  slot_t good_slot[P];
  logic [P-1:0] good_valid;
  logic [P-1:0] newer;
  logic [P-1:0] identity_set;
  logic [P-1:0] converged;
  logic [P-1:0] stale;
  logic [P-1:0] committed_bank;
  logic [P-1:0] need_identity;
  logic [P-1:0] apply_pending;
  logic [P-1:0] trip_pending;
  logic [P-1:0] rescale_pending;
  logic [P-1:0] adapt_enable_q;
  logic [P-1:0] protect_q;
  logic [RUN_W-1:0] below_run[P];
  logic [31:0] visit_timer[P];
  logic [DR_GAIN_W-1:0] rescale_gain[P];
  dr_float_t nmse[P];
  dr_float_t good_nmse[P];
  dr_float_t ref_gain[P];
  dr_corr_req_t basis_q[P];

  // Path eligibility
  logic [P-1:0] adapt_enable;
  logic [P-1:0] visit_allowed;
  logic [P-1:0] eligible;
  logic [P-1:0] structure_changed;
  logic [P-1:0] bank_lost;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      adapt_enable[p] = path_cfg[p].enable && path_cfg[p].dpd_enable && cfg.path_enable[p];
      visit_allowed[p] = adapt_enable[p] && cfg.loop_enable && !protect[p]
          && dpd_status[p].bank_pending == '0;
      eligible[p] = visit_allowed[p] && (!converged[p] || visit_timer[p] >= cfg.track_interval);
      structure_changed[p] = clean_basis(cfg.basis[p]) != basis_q[p];
      bank_lost[p] = dpd_status[p].active_bank != committed_bank[p];
    end
  end

  // Round robin from the path after the last visit
  logic  next_found;
  path_t next_path;

  always_comb begin
    logic [DR_PATH_W:0] candidate;
    next_found = 1'b0;
    next_path  = '0;
    for (int offset = P; offset >= 1; offset--) begin
      candidate = (DR_PATH_W + 1)'(last_visit) + (DR_PATH_W + 1)'(offset);
      if (candidate >= (DR_PATH_W + 1)'(P)) begin
        candidate = candidate - (DR_PATH_W + 1)'(P);
      end
      if (eligible[candidate[DR_PATH_W-1:0]]) begin
        next_found = 1'b1;
        next_path  = candidate[DR_PATH_W-1:0];
      end
    end
  end

  // Protection trips and gain changes wait for the point between iterations
  logic  trip_found;
  path_t trip_path;
  logic  rescale_found;
  path_t rescale_path;

  always_comb begin
    trip_found = 1'b0;
    trip_path = '0;
    rescale_found = 1'b0;
    rescale_path = '0;
    for (int p = P - 1; p >= 0; p--) begin
      if (trip_pending[p] && adapt_enable[p] && cfg.loop_enable
          && dpd_status[p].bank_pending == '0) begin
        trip_found = 1'b1;
        trip_path  = path_t'(p);
      end
      if (rescale_pending[p] && !gain_change[p]) begin
        rescale_found = 1'b1;
        rescale_path  = path_t'(p);
      end
    end
  end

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

  // Integer to float, two stages, round to nearest even
  logic convert_start;
  logic [WIDE_W-1:0] convert_in;
  logic convert_valid_a;
  logic convert_done;
  logic [WIDE_W-1:0] convert_norm;
  logic [LZ_W-1:0] convert_lz;
  logic convert_zero;
  dr_float_t convert_out;

  logic [LZ_W-1:0] zeros;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [24:0] rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic round_bit;
  logic sticky;

  always_comb begin
    zeros = LZ_W'(WIDE_W);
    for (int i = 0; i < WIDE_W; i++) begin
      if (convert_in[i]) begin
        zeros = LZ_W'(WIDE_W - 1 - i);
      end
    end
    round_bit = convert_norm[WIDE_W-25];
    sticky = |convert_norm[WIDE_W-26:0];
    rounded = {1'b0, convert_norm[WIDE_W-1-:24]}
        + 25'(round_bit && (sticky || convert_norm[WIDE_W-24]));
  end

  always_ff @(posedge clk) begin
    convert_lz <= zeros;
    convert_zero <= (convert_in == '0);
    convert_norm <= convert_in << zeros;
    convert_out.sign <= 1'b0;
    convert_out.exponent <= 8'(DR_FLOAT_BIAS + WIDE_W - 1) - 8'(convert_lz) + 8'(rounded[24]);
    convert_out.fraction <= rounded[24] ? '0 : rounded[22:0];
    if (convert_zero) begin
      convert_out <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_valid_a <= 1'b0;
      convert_done    <= 1'b0;
    end else begin
      convert_valid_a <= convert_start;
      convert_done    <= convert_valid_a;
    end
  end

  // Reciprocal square root
  logic root_start;
  dr_float_t root_in;
  logic root_done;
  dr_float_t root_out;

  /* verilator lint_off PINCONNECTEMPTY */
  dr_solve_pivot u_root (
      .clk           (clk),
      .rst_n         (rst_n),
      .check         (root_start),
      .pivot         (root_in),
      .floor_absolute('0),
      .fail          (),
      .out_valid     (root_done),
      .inverse       (root_out)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Scalar products on the regeneration MAC
  logic scalar_start;
  dr_cfloat_t scalar_a;
  dr_cfloat_t scalar_b;
  logic scalar_done;
  /* verilator lint_off UNUSEDSIGNAL */
  dr_cfloat_t scalar_result;
  /* verilator lint_on UNUSEDSIGNAL */

  // Regeneration and actuator writes
  dr_loop_job_t job;
  logic job_valid;
  logic job_ready;
  logic job_done;
  logic job_refused;
  logic job_bank;
  job_kind_e job_kind;
  return_e job_return;
  logic coeff_write;
  logic dc_write;

  dr_loop_regen #(
      .CFG      (CFG),
      .job_t    (dr_loop_job_t),
      .dpd_req_t(dpd_req_t),
      .dpd_rsp_t(dpd_rsp_t)
  ) u_regen (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .job_done     (job_done),
      .job_refused  (job_refused),
      .job_bank     (job_bank),
      .coeff_write  (coeff_write),
      .coeff_path   (cmd.path),
      .coeff_index  (cmd.index),
      .coeff_value  (cmd.value),
      .dc_write     (dc_write),
      .dc_index     (solve_rsp.index),
      .dc_value     (solve_rsp.value),
      .scalar_valid (scalar_start),
      .scalar_a     (scalar_a),
      .scalar_b     (scalar_b),
      .scalar_c     ('0),
      .scalar_done  (scalar_done),
      .scalar_result(scalar_result),
      .dpd_status   (dpd_status),
      .dpd_req_valid(dpd_req_valid),
      .dpd_req_ready(dpd_req_ready),
      .dpd_req      (dpd_req),
      .dpd_rsp_valid(dpd_rsp_valid),
      .dpd_rsp      (dpd_rsp),
      .dpd_lock     (dpd_lock)
  );

  // Commands
  logic rescale_busy;
  logic cmd_take;

  assign rescale_busy = state inside {S_GAIN_NEW, S_GAIN_OLD, S_GAIN_ROOT, S_GAIN_SQUARE,
      S_GAIN_RATIO, S_GAIN_APPLY};
  assign cmd_ready = job_ready && !job_valid && !rescale_busy;
  assign cmd_take = cmd_valid && cmd_ready && (32'(cmd.path) < P);
  assign coeff_write = cmd_take && cmd.op == DR_LOOP_CMD_COEFF;

  // Handshakes
  assign cap_rsp_ready = (state == S_CAPTURE);
  assign align_rsp_ready = (state == S_ALIGN_WAIT);
  assign corr_rsp_ready = (state == S_CORR_WAIT);
  assign solve_rsp_ready = (state == S_SOLVE);
  assign dc_write = solve_rsp_valid && solve_rsp_ready && !solve_rsp.failed;

  // Sequencer working registers
  logic op_busy;
  logic [15:0] settle_count;
  logic [3:0] attempts;
  logic [31:0] iter_count;
  logic iter_running;
  logic solve_bad;
  dr_corr_rsp_t corr_result;
  dr_float_t reference_float;
  dr_float_t error_float;
  dr_float_t inverse;
  dr_float_t measured;
  dr_float_t limit;
  slot_t spare;
  logic [DR_GAIN_W-1:0] gain_new;
  dr_float_t gain_float;
  dr_adapt_event_t event_next;
  path_t event_path_next;
  logic [31:0] iter_cycles;
  dr_cap_status_e last_reject;
  path_t last_reject_path;
  dr_adapt_event_t event_pulse;
  path_t event_path;

  assign spare = spare_slot(active_slot[current], good_slot[current]);

  // Judgement of the active set from the capture's NMSE
  logic judged_newer;
  logic above_ceiling;
  logic within_margin;
  logic below_target;
  logic [RUN_W-1:0] run_next;
  logic [RUN_W-1:0] run_needed;

  always_comb begin
    judged_newer = newer[current];
    above_ceiling = !float_below(measured, snap.nmse_ceiling);
    within_margin = !float_below(limit, measured);
    below_target = float_below(measured, snap.nmse_target);
    run_next = (below_run[current] == '1) ? below_run[current] : below_run[current] + RUN_W'(1);
    run_needed = (snap.converge_count == '0) ? RUN_W'(1) : snap.converge_count;
  end

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      current <= '0;
      last_visit <= path_t'(P - 1);
      good_valid <= '0;
      newer <= '0;
      identity_set <= '0;
      converged <= '0;
      stale <= '0;
      committed_bank <= '0;
      need_identity <= '0;
      apply_pending <= '0;
      trip_pending <= '0;
      rescale_pending <= '0;
      adapt_enable_q <= '0;
      protect_q <= '0;
      for (int p = 0; p < P; p++) begin
        active_slot[p] <= '0;
        good_slot[p] <= '0;
        below_run[p] <= '0;
        visit_timer[p] <= '0;
        rescale_gain[p] <= '0;
        nmse[p] <= '0;
        good_nmse[p] <= FLOAT_MAX;
        ref_gain[p] <= '0;
        basis_q[p] <= '0;
      end
      snap <= '0;
      op_busy <= 1'b0;
      settle_count <= '0;
      attempts <= '0;
      iter_count <= '0;
      iter_running <= 1'b0;
      solve_bad <= 1'b0;
      corr_result <= '0;
      reference_float <= '0;
      error_float <= '0;
      inverse <= '0;
      measured <= '0;
      limit <= '0;
      gain_new <= '0;
      gain_float <= '0;
      job <= '0;
      job_valid <= 1'b0;
      job_kind <= J_LOAD;
      job_return <= R_DONE;
      cap_req_valid <= 1'b0;
      align_req_valid <= 1'b0;
      corr_req_valid <= 1'b0;
      run_valid <= 1'b0;
      convert_start <= 1'b0;
      convert_in <= '0;
      root_start <= 1'b0;
      root_in <= '0;
      scalar_start <= 1'b0;
      scalar_a <= '0;
      scalar_b <= '0;
      obs_select <= '0;
      obs_select_valid <= 1'b0;
      iter_cycles <= '0;
      last_reject <= DR_CAP_OK;
      last_reject_path <= '0;
      event_pulse <= '0;
      event_path <= '0;
    end else begin
      convert_start <= 1'b0;
      root_start <= 1'b0;
      scalar_start <= 1'b0;
      event_pulse <= event_next;
      event_path <= event_path_next;

      // Edges, timers and commands
      adapt_enable_q <= adapt_enable;
      protect_q <= protect;
      for (int p = 0; p < P; p++) begin
        if (adapt_enable[p] && !adapt_enable_q[p]) begin
          need_identity[p] <= 1'b1;
        end
        if (protect[p] && !protect_q[p] && newer[p]) begin
          trip_pending[p] <= 1'b1;
        end
        if (gain_change[p]) begin
          rescale_pending[p] <= 1'b1;
          if (!rescale_pending[p]) begin
            rescale_gain[p] <= gain_prev[p];
          end
        end
        if (visit_timer[p] != '1) begin
          visit_timer[p] <= visit_timer[p] + 32'd1;
        end
      end
      if (cmd_take && cmd.op == DR_LOOP_CMD_APPLY) begin
        apply_pending[cmd.path] <= 1'b1;
      end
      if (cmd_take && cmd.op == DR_LOOP_CMD_REF_GAIN) begin
        ref_gain[cmd.path] <= cmd.value.re;
        rescale_pending[cmd.path] <= 1'b0;
      end
      if (iter_running) begin
        iter_count <= iter_count + 32'd1;
      end
      if (job_valid && job_ready) begin
        job_valid <= 1'b0;
      end

      unique case (state)
        S_IDLE: begin
          iter_running <= 1'b0;
          if (!cfg.loop_enable) begin
            obs_select_valid <= 1'b0;
          end
          if (rescale_found) begin
            current <= rescale_path;
            gain_new <= path_cfg[rescale_path].txout.gain;
            rescale_pending[rescale_path] <= 1'b0;
            state <= S_GAIN_NEW;
          end else if (trip_found) begin
            current <= trip_path;
            trip_pending[trip_path] <= 1'b0;
            if (newer[trip_path]) begin
              newer[trip_path] <= 1'b0;
              active_slot[trip_path] <= good_slot[trip_path];
              stale[trip_path] <= 1'b1;
              converged[trip_path] <= 1'b0;
              below_run[trip_path] <= '0;
              job_return <= R_IDLE;
              job_kind <= J_LOAD;
              job <= '0;
              job.load <= 1'b1;
              job.path <= trip_path;
              job.source <= good_slot[trip_path];
              job.basis <= basis_q[trip_path];
              job_valid <= 1'b1;
              state <= S_JOB;
            end
          end else if (next_found) begin
            current <= next_path;
            state   <= S_HOUSE;
          end
        end

        S_HOUSE: begin
          job <= '0;
          job.path <= current;
          if (!visit_allowed[current]) begin
            state <= S_DONE;
          end else if (need_identity[current]) begin
            need_identity[current] <= 1'b0;
            job.mode <= DR_LOOP_BUILD_IDENTITY;
            job.target <= spare;
            job.basis <= clean_basis(cfg.basis[current]);
            job.source_basis <= clean_basis(cfg.basis[current]);
            job_kind <= J_IDENTITY;
            job_return <= R_HOUSE;
            job_valid <= 1'b1;
            state <= S_JOB;
          end else if (structure_changed[current]) begin
            job.mode <= DR_LOOP_BUILD_COPY;
            job.source <= active_slot[current];
            job.target <= spare;
            job.basis <= clean_basis(cfg.basis[current]);
            job.source_basis <= basis_q[current];
            job_kind <= J_REMAP;
            job_valid <= 1'b1;
            state <= S_JOB;
          end else if (apply_pending[current]) begin
            apply_pending[current] <= 1'b0;
            job.mode <= DR_LOOP_BUILD_COPY;
            job.source <= slot_t'(SOFT_SLOT);
            job.target <= spare;
            job.basis <= basis_q[current];
            job.source_basis <= basis_q[current];
            job_kind <= J_APPLY;
            job_valid <= 1'b1;
            state <= S_JOB;
          end else if (stale[current] || bank_lost[current]) begin
            job.load <= 1'b1;
            job.source <= active_slot[current];
            job.basis <= basis_q[current];
            job_kind <= J_LOAD;
            job_return <= R_HOUSE;
            job_valid <= 1'b1;
            state <= S_JOB;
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

        S_SETTLE: begin
          if (settle_count == '0) begin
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
              if (attempts < snap.cap_retries) begin
                attempts <= attempts + 4'd1;
                cap_req_valid <= 1'b1;
                state <= S_ARM;
              end else begin
                state <= S_DONE;
              end
            end else if (cap_rsp.bank != committed_bank[current]) begin
              stale[current] <= 1'b1;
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
            state <= S_NMSE_REF;
          end
        end

        // NMSE = error energy * (1 / sqrt(reference energy))^2
        S_NMSE_REF: begin
          if (!op_busy) begin
            op_busy <= 1'b1;
            convert_start <= 1'b1;
            convert_in <= (corr_result.reference_energy == '0) ? WIDE_W'(1) :
                corr_result.reference_energy;
          end else if (convert_done) begin
            op_busy <= 1'b0;
            reference_float <= convert_out;
            state <= S_NMSE_ERR;
          end
        end

        S_NMSE_ERR: begin
          if (!op_busy) begin
            op_busy <= 1'b1;
            convert_start <= 1'b1;
            convert_in <= corr_result.error_energy;
          end else if (convert_done) begin
            op_busy <= 1'b0;
            error_float <= convert_out;
            state <= S_NMSE_ROOT;
          end
        end

        S_NMSE_ROOT: begin
          if (!op_busy) begin
            op_busy <= 1'b1;
            root_start <= 1'b1;
            root_in <= reference_float;
          end else if (root_done) begin
            op_busy <= 1'b0;
            inverse <= root_out;
            state   <= S_NMSE_SQUARE;
          end
        end

        S_NMSE_SQUARE, S_NMSE_RATIO, S_NMSE_LIMIT, S_GAIN_SQUARE, S_GAIN_RATIO, S_GAIN_APPLY: begin
          if (!op_busy) begin
            op_busy <= 1'b1;
            scalar_start <= 1'b1;
            scalar_a <= '0;
            scalar_b <= '0;
            unique case (state)
              S_NMSE_SQUARE, S_GAIN_SQUARE: begin
                scalar_a.re <= inverse;
                scalar_b.re <= inverse;
              end
              S_NMSE_RATIO: begin
                scalar_a.re <= inverse;
                scalar_b.re <= error_float;
              end
              S_NMSE_LIMIT: begin
                scalar_a.re <= good_nmse[current];
                scalar_b.re <= snap.nmse_margin;
              end
              S_GAIN_RATIO: begin
                scalar_a.re <= inverse;
                scalar_b.re <= gain_float;
              end
              default: begin
                scalar_a.re <= inverse;
                scalar_b.re <= ref_gain[current];
              end
            endcase
          end else if (scalar_done) begin
            op_busy <= 1'b0;
            unique case (state)
              S_NMSE_SQUARE: begin
                inverse <= scalar_result.re;
                state   <= S_NMSE_RATIO;
              end
              S_NMSE_RATIO: begin
                measured <= scalar_result.re;
                state <= S_NMSE_LIMIT;
              end
              S_NMSE_LIMIT: begin
                limit <= scalar_result.re;
                state <= S_JUDGE;
              end
              S_GAIN_SQUARE: begin
                inverse <= scalar_result.re;
                state   <= S_GAIN_RATIO;
              end
              S_GAIN_RATIO: begin
                inverse <= scalar_result.re;
                state   <= S_GAIN_APPLY;
              end
              default: begin
                ref_gain[current] <= scalar_result.re;
                state <= S_IDLE;
              end
            endcase
          end
        end

        S_JUDGE: begin
          nmse[current] <= measured;
          if (judged_newer && (!within_margin || above_ceiling)) begin
            newer[current] <= 1'b0;
            active_slot[current] <= good_slot[current];
            stale[current] <= 1'b1;
            converged[current] <= 1'b0;
            below_run[current] <= '0;
            job <= '0;
            job.load <= 1'b1;
            job.path <= current;
            job.source <= good_slot[current];
            job.basis <= basis_q[current];
            job_kind <= J_LOAD;
            job_return <= R_DONE;
            job_valid <= 1'b1;
            state <= S_JOB;
          end else if (!judged_newer && above_ceiling && !identity_set[current]) begin
            good_nmse[current] <= measured;
            converged[current] <= 1'b0;
            below_run[current] <= '0;
            job <= '0;
            job.path <= current;
            job.mode <= DR_LOOP_BUILD_IDENTITY;
            job.target <= spare;
            job.basis <= basis_q[current];
            job.source_basis <= basis_q[current];
            job_kind <= J_IDENTITY;
            job_return <= R_DONE;
            job_valid <= 1'b1;
            state <= S_JOB;
          end else begin
            good_nmse[current] <= measured;
            good_slot[current] <= active_slot[current];
            good_valid[current] <= 1'b1;
            newer[current] <= 1'b0;
            below_run[current] <= below_target ? run_next : '0;
            if (!below_target) begin
              converged[current] <= 1'b0;
            end else if (run_next >= run_needed) begin
              converged[current] <= 1'b1;
            end
            if (corr_result.size == '0) begin
              state <= S_DONE;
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
            if (solve_rsp.failed) begin
              state <= S_DONE;
            end else if (solve_rsp.last) begin
              state <= (solve_bad || solve_rsp.overflow) ? S_DONE : S_UPDATE;
            end
          end
        end

        S_UPDATE: begin
          if (!visit_allowed[current]) begin
            state <= S_DONE;
          end else begin
            job <= '0;
            job.path <= current;
            job.mode <= DR_LOOP_BUILD_UPDATE;
            job.source <= active_slot[current];
            job.target <= spare;
            job.basis <= basis_q[current];
            job.source_basis <= basis_q[current];
            job.step <= snap.step;
            job_kind <= J_UPDATE;
            job_valid <= 1'b1;
            state <= S_JOB;
          end
        end

        // Builds chain into the load that makes them active
        S_JOB: begin
          if (job_done) begin
            job <= '0;
            job.load <= 1'b1;
            job.path <= current;
            job.basis <= basis_q[current];
            job.source <= active_slot[current];
            unique case (job_kind)
              J_IDENTITY: begin
                active_slot[current] <= job.target;
                good_slot[current] <= job.target;
                good_valid[current] <= 1'b1;
                newer[current] <= 1'b0;
                identity_set[current] <= 1'b1;
                good_nmse[current] <= FLOAT_MAX;
                converged[current] <= 1'b0;
                below_run[current] <= '0;
                stale[current] <= 1'b1;
                basis_q[current] <= job.basis;
                job.basis <= job.basis;
                job.source <= job.target;
                job_kind <= J_LOAD;
                job_valid <= 1'b1;
              end
              J_APPLY: begin
                active_slot[current] <= job.target;
                good_slot[current] <= job.target;
                good_valid[current] <= 1'b1;
                newer[current] <= 1'b0;
                identity_set[current] <= 1'b0;
                good_nmse[current] <= FLOAT_MAX;
                stale[current] <= 1'b1;
                job.source <= job.target;
                job_kind <= J_LOAD;
                job_return <= R_HOUSE;
                job_valid <= 1'b1;
              end
              J_REMAP: begin
                if (good_slot[current] != active_slot[current]) begin
                  job.load <= 1'b0;
                  job.mode <= DR_LOOP_BUILD_COPY;
                  job.source <= good_slot[current];
                  job.target <= active_slot[current];
                  job.source_basis <= basis_q[current];
                  job.basis <= job.basis;
                  good_slot[current] <= active_slot[current];
                  job_kind <= J_REMAP_GOOD;
                end else begin
                  good_slot[current] <= job.target;
                  basis_q[current] <= job.basis;
                  job.basis <= job.basis;
                  stale[current] <= 1'b1;
                  job_kind <= J_LOAD;
                  job_return <= R_HOUSE;
                end
                active_slot[current] <= job.target;
                job.source <= job.target;
                job_valid <= 1'b1;
              end
              J_REMAP_GOOD: begin
                basis_q[current] <= job.basis;
                job.basis <= job.basis;
                stale[current] <= 1'b1;
                job_kind <= J_LOAD;
                job_return <= R_HOUSE;
                job_valid <= 1'b1;
              end
              J_UPDATE: begin
                job.source <= job.target;
                job_kind   <= J_LOAD_UPDATE;
                job_valid  <= 1'b1;
              end
              J_LOAD_UPDATE: begin
                iter_running <= 1'b0;
                if (!job_refused) begin
                  active_slot[current] <= job.source;
                  newer[current] <= 1'b1;
                  identity_set[current] <= 1'b0;
                  committed_bank[current] <= job_bank;
                  iter_cycles <= iter_count;
                end
                state <= S_DONE;
              end
              default: begin
                if (!job_refused) begin
                  stale[current] <= 1'b0;
                  committed_bank[current] <= job_bank;
                end
                unique case (job_return)
                  R_HOUSE: state <= job_refused ? S_DONE : S_HOUSE;
                  R_IDLE:  state <= S_IDLE;
                  default: state <= S_DONE;
                endcase
              end
            endcase
          end
        end

        S_DONE: begin
          visit_timer[current] <= '0;
          last_visit <= current;
          state <= S_IDLE;
        end

        // G_ref times old gain over new gain, zero when either gain is zero
        S_GAIN_NEW: begin
          if (gain_new == '0 || rescale_gain[current] == '0) begin
            ref_gain[current] <= '0;
            state <= S_IDLE;
          end else if (!op_busy) begin
            op_busy <= 1'b1;
            convert_start <= 1'b1;
            convert_in <= WIDE_W'(gain_new);
          end else if (convert_done) begin
            op_busy <= 1'b0;
            root_in <= convert_out;
            state   <= S_GAIN_OLD;
          end
        end

        S_GAIN_OLD: begin
          if (!op_busy) begin
            op_busy <= 1'b1;
            convert_start <= 1'b1;
            convert_in <= WIDE_W'(rescale_gain[current]);
          end else if (convert_done) begin
            op_busy <= 1'b0;
            gain_float <= convert_out;
            state <= S_GAIN_ROOT;
          end
        end

        S_GAIN_ROOT: begin
          if (!op_busy) begin
            op_busy <= 1'b1;
            root_start <= 1'b1;
          end else if (root_done) begin
            op_busy <= 1'b0;
            inverse <= root_out;
            state   <= S_GAIN_SQUARE;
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
      event_next.retries_exhausted = (attempts >= snap.cap_retries);
    end
    if (state == S_JUDGE) begin
      if (judged_newer && (!within_margin || above_ceiling)) begin
        event_next.diverged = 1'b1;
        event_next.rolled_back = 1'b1;
      end else if (!judged_newer && above_ceiling && !identity_set[current]) begin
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
    if (state == S_JOB && job_done && job_kind == J_LOAD_UPDATE && !job_refused) begin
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

    corr_req = basis_q[current];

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
    status.busy = (state != S_IDLE);
    status.path = current;
    unique case (state)
      S_IDLE, S_DONE: status.phase = DR_PHASE_IDLE;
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
      {cap_req_valid, align_req_valid, corr_req_valid, run_valid, job_valid}
  ));

  a_build_spare_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job.load |-> job.target != active_slot[current]
      && (job.target != good_slot[current] || job_kind == J_REMAP_GOOD));

  a_settle_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_req_valid |-> obs_select_valid && obs_select == current);

  a_protected_not_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == S_HOUSE && protect[current] |=> state != S_SETTLE);

  for (genvar p = 0; p < P; p++) begin : g_path_checks
    a_good_slot_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_slot[p] != slot_t'(SOFT_SLOT) && good_slot[p] != slot_t'(SOFT_SLOT));
  end
`endif

endmodule
