// Visit sequencer of dr_loop. At its idle point it takes a pending G_ref
// rescale first, then a protection rollback, then the next path in round
// robin. A visit settles the path's housekeeping, switches the observation,
// captures, aligns and correlates, and after dr_loop_judge has judged the
// capture it asks dr_loop_sets for the rollback, identity reload, accept or
// update that follows.
module dr_loop_visit
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    localparam int unsigned P = CFG.paths
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    input dr_adapt_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                 next_found,
    input  logic [DR_PATH_W-1:0] next_path,
    input  logic                 trip_found,
    input  logic [DR_PATH_W-1:0] trip_path,
    input  logic                 rescale_found,
    input  logic [DR_PATH_W-1:0] rescale_path,
    input  logic [        P-1:0] visit_allowed,
    input  logic                 gain_pending,
    output logic                 idle,
    output logic                 visit_end,
    output logic                 rescaling,
    output logic [DR_PATH_W-1:0] current,
    output logic [        P-1:0] current_select,

    output logic                    sets_valid,
    input  logic                    sets_ready,
    output dr_loop_set_op_e         sets_op,
    input  logic                    sets_done,
    input  logic                    sets_refused,
    input  logic            [P-1:0] newer,
    input  logic            [P-1:0] committed_bank,
    output dr_float_t               step,

    output dr_float_t                   nmse_margin,
    output dr_float_t                   nmse_ceiling,
    output dr_float_t                   nmse_target,
    output logic      [            7:0] converge_count,
    output logic                        align_take,
    output logic                        measure_start,
    output logic                        measuring,
    output logic                        judging,
    output logic      [DR_ENERGY_W-1:0] error_energy,
    output logic      [DR_ENERGY_W-1:0] reference_energy,
    input  logic                        measure_done,
    input  logic                        rescale_done,
    input  logic                        diverged,
    input  logic                        reload,
    input  logic                        converge_event,
    input  dr_float_t                   ref_gain_current,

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
    input  dr_corr_req_t corr_basis,
    output dr_corr_req_t corr_req,
    input  logic         corr_rsp_valid,
    output logic         corr_rsp_ready,
    input  dr_corr_rsp_t corr_rsp,

    output logic          run_valid,
    input  logic          run_ready,
    output dr_solve_req_t run_req,
    input  logic          solve_rsp_valid,
    output logic          solve_rsp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dr_solve_rsp_t solve_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          dc_write,

    output logic                            busy,
    output dr_adapt_phase_e                 phase,
    output logic            [         31:0] iter_cycles,
    output dr_cap_status_e                  last_reject,
    output logic            [DR_PATH_W-1:0] last_reject_path,
    output dr_adapt_event_t                 event_pulse,
    output logic            [DR_PATH_W-1:0] event_path
);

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

  // Settings taken at the first arm of a visit. Only the solve, capture and
  // judgement fields are read, and synthesis drops the flops of the others.
  /* verilator lint_off UNUSEDSIGNAL */
  dr_adapt_cfg_t snap;
  /* verilator lint_on UNUSEDSIGNAL */

  state_e state;
  dr_corr_rsp_t corr_result;

  // Capture length clamp, applied once here so that every engine unit sees
  // the same length while CAP_LENGTH still reads back the code as written
  localparam int unsigned CAP_LEN_MIN = 10;
  localparam int unsigned CAP_LEN_MAX = $clog2(CFG.capture_depth);

  dr_adapt_cfg_t cfg_clamped;

  always_comb begin
    cfg_clamped = cfg;
    if (cfg.cap_length_log2 < DR_CAP_LEN_W'(CAP_LEN_MIN)) begin
      cfg_clamped.cap_length_log2 = DR_CAP_LEN_W'(CAP_LEN_MIN);
    end else if (cfg.cap_length_log2 > DR_CAP_LEN_W'(CAP_LEN_MAX)) begin
      cfg_clamped.cap_length_log2 = DR_CAP_LEN_W'(CAP_LEN_MAX);
    end
  end

  assign idle = (state == S_IDLE);
  assign visit_end = (state == S_DONE);
  assign rescaling = (state == S_GAIN);
  assign step = snap.step;
  assign nmse_margin = snap.nmse_margin;
  assign nmse_ceiling = snap.nmse_ceiling;
  assign nmse_target = snap.nmse_target;
  assign converge_count = snap.converge_count;
  assign error_energy = corr_result.error_energy;
  assign reference_energy = corr_result.reference_energy;

  // Handshakes
  assign cap_rsp_ready = (state == S_CAPTURE);
  assign align_rsp_ready = (state == S_ALIGN_WAIT);
  assign corr_rsp_ready = (state == S_CORR_WAIT);
  assign solve_rsp_ready = (state == S_SOLVE);
  assign dc_write = solve_rsp_valid && solve_rsp_ready && !solve_rsp.failed;

  // Steps of the judgement
  assign align_take = (state == S_ALIGN_WAIT) && align_rsp_valid && !align_rsp.failed;
  assign measure_start = (state == S_CORR_WAIT) && corr_rsp_valid;
  assign measuring = (state == S_NMSE);
  assign judging = (state == S_JUDGE);

  // Working registers
  logic [15:0] settle_count;
  logic [3:0] attempts;
  logic [31:0] iter_count;
  logic iter_running;
  logic solve_bad;
  logic sets_return_idle;
  dr_adapt_event_t event_next;
  path_t event_path_next;

  // Sequencer. current_select follows current one-hot, for the word selects
  // in dr_loop and dr_loop_judge. While a rescale of the path waits we arm no
  // capture and use no response, because a capture after a gain commit would
  // be judged against the old G_ref and look diverged. The visit ends and the
  // idle point rescales.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      current <= '0;
      current_select <= P'(1);
      snap <= '0;
      settle_count <= '0;
      attempts <= '0;
      iter_count <= '0;
      iter_running <= 1'b0;
      solve_bad <= 1'b0;
      corr_result <= '0;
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
      sets_valid  <= 1'b0;
      if (iter_running) begin
        iter_count <= iter_count + 32'd1;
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
            current_select <= P'(1) << rescale_path;
            state <= S_GAIN;
          end else if (trip_found) begin
            current <= trip_path;
            current_select <= P'(1) << trip_path;
            if (newer[trip_path]) begin
              sets_valid <= 1'b1;
              sets_op <= DR_LOOP_SET_ROLLBACK;
              sets_return_idle <= 1'b1;
              state <= S_SETS;
            end
          end else if (next_found) begin
            current <= next_path;
            current_select <= P'(1) << next_path;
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
              snap <= cfg_clamped;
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
            state <= S_NMSE;
          end
        end

        S_NMSE: begin
          if (measure_done) begin
            state <= S_JUDGE;
          end
        end

        S_JUDGE: begin
          sets_valid <= 1'b1;
          if (diverged) begin
            sets_op <= DR_LOOP_SET_ROLLBACK;
            state   <= S_SETS;
          end else if (reload) begin
            sets_op <= DR_LOOP_SET_IDENTITY;
            state   <= S_SETS;
          end else begin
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

        S_GAIN: begin
          if (rescale_done) begin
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
        event_next.converged = converge_event;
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
    align_req.ref_gain = ref_gain_current;

    corr_req = corr_basis;

    run_req = '0;
    run_req.op = DR_SOLVE_RUN;
    run_req.size = corr_result.size;
    run_req.matrix_exp = corr_result.matrix_exp;
    run_req.vector_exp = corr_result.vector_exp;
    run_req.rho = snap.rho;
    run_req.pivot_floor = snap.pivot_floor;
  end

  // Phase for the status
  always_comb begin
    busy = !(state inside {S_IDLE, S_GAIN});
    unique case (state)
      S_IDLE, S_DONE, S_GAIN: phase = DR_PHASE_IDLE;
      S_HOUSE, S_SETTLE: phase = DR_PHASE_SETTLE;
      S_ARM, S_CAPTURE: phase = DR_PHASE_CAPTURE;
      S_ALIGN, S_ALIGN_WAIT: phase = DR_PHASE_ALIGN;
      S_CORR, S_CORR_WAIT: phase = DR_PHASE_CORRELATE;
      S_RUN, S_SOLVE: phase = DR_PHASE_SOLVE;
      default: phase = DR_PHASE_UPDATE;
    endcase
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

  a_current_select :
  assert property (@(posedge clk) disable iff (!rst_n) current_select == P'(1) << current);

  a_snap_length_clamped :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_req_valid || align_req_valid |->
      32'(snap.cap_length_log2) >= CAP_LEN_MIN && 32'(snap.cap_length_log2) <= CAP_LEN_MAX);

  a_events_one_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_pulse.rolled_back == event_pulse.diverged);
`endif

endmodule
