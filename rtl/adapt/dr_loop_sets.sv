// Coefficient-set bookkeeping of dr_loop. For each path it keeps which of
// three slots holds the active and the last good set, their structure and the
// bank of the last commit. A request (housekeeping, accept, rollback,
// identity or update) is turned into builds and a load on dr_loop_regen, and
// the pointers move only when the RAM holds what they name.
module dr_loop_sets
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type dpd_req_t = dr_dpd_req_t,
    parameter type dpd_rsp_t = dr_dpd_rsp_t,
    localparam int unsigned P = CFG.paths
) (
    input logic clk,
    input logic rst_n,

    input  dr_corr_req_t [DR_MAX_PATHS-1:0] cfg_basis,
    input  logic         [           P-1:0] need_identity,
    input  logic         [           P-1:0] apply_pending,
    output logic                            identity_taken,
    output logic                            apply_taken,

    input  logic                            request_valid,
    output logic                            request_ready,
    input  dr_loop_set_op_e                 request_op,
    input  logic            [DR_PATH_W-1:0] request_path,
    input  logic            [        P-1:0] request_select,
    input  dr_float_t                       request_step,
    output logic                            done,
    output logic                            refused,
    output logic                            fresh,

    output logic         [P-1:0] newer,
    output logic         [P-1:0] identity_set,
    output logic         [P-1:0] good_valid,
    output logic         [P-1:0] committed_bank,
    output dr_corr_req_t [P-1:0] basis,

    input logic                        coeff_write,
    input logic       [ DR_PATH_W-1:0] coeff_path,
    input logic       [DR_COEFF_W-1:0] coeff_index,
    input dr_cfloat_t                  coeff_value,
    input logic                        dc_write,
    input logic       [DR_COEFF_W-1:0] dc_index,
    input dr_cfloat_t                  dc_value,

    input  logic       scalar_valid,
    input  dr_cfloat_t scalar_a,
    input  dr_cfloat_t scalar_b,
    output logic       scalar_done,
    output dr_cfloat_t scalar_result,

    input  dr_dpd_status_t [P-1:0] dpd_status,
    output logic           [P-1:0] dpd_req_valid,
    input  logic           [P-1:0] dpd_req_ready,
    output dpd_req_t               dpd_req,
    input  logic           [P-1:0] dpd_rsp_valid,
    input  dpd_rsp_t       [P-1:0] dpd_rsp,
    output logic           [P-1:0] dpd_lock,
    output logic                   busy
);

  localparam int unsigned SOFT_SLOT = DR_LOOP_SLOTS - 1;

  typedef logic [DR_LOOP_SLOT_W-1:0] slot_t;
  typedef logic [DR_PATH_W-1:0] path_t;

  // What the running job is for, which decides the step after it
  typedef enum logic [2:0] {
    J_IDENTITY,
    J_REMAP,
    J_REMAP_GOOD,
    J_APPLY,
    J_UPDATE,
    J_LOAD,
    J_LOAD_UPDATE
  } job_kind_e;

  typedef enum logic [1:0] {
    T_IDLE,
    T_HOUSE,
    T_JOB
  } state_e;

  // Branches past CFG.branches and the fields of disabled branches are cleared,
  // so that only a change that matters to the actuator counts as a new structure
  function automatic dr_corr_req_t clean_basis(dr_corr_req_t value);
    clean_basis = value;
    for (int k = 0; k < DR_MAX_BRANCHES; k++) begin
      if (k >= CFG.branches || !value.structure.enable[k]) begin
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
  logic [P-1:0] current_select;
  job_kind_e job_kind;
  logic house_return;
  slot_t active_slot[P];
  slot_t good_slot[P];
  logic [P-1:0] stale;
  logic [P-1:0] good_identity;
  logic [P-1:0] structure_changed;
  logic [P-1:0] bank_lost;
  slot_t spare;

  dr_corr_req_t [P-1:0] cfg_clean;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      cfg_clean[p] = clean_basis(cfg_basis[p]);
      structure_changed[p] = cfg_clean[p] != basis[p];
      bank_lost[p] = dpd_status[p].active_bank != committed_bank[p];
    end
  end

  // Words of the current and the requested path, selected one-hot, so that
  // no path bit drives every word
  slot_t current_active;
  slot_t current_good;
  dr_corr_req_t current_basis;
  dr_corr_req_t current_cfg_basis;
  logic current_need_identity;
  logic current_changed;
  logic current_apply;
  logic current_stale;
  slot_t request_active;
  slot_t request_good;
  dr_corr_req_t request_basis;

  always_comb begin
    current_active = '0;
    current_good = '0;
    current_basis = '0;
    current_cfg_basis = '0;
    request_active = '0;
    request_good = '0;
    request_basis = '0;
    for (int p = 0; p < P; p++) begin
      if (current_select[p]) begin
        current_active |= active_slot[p];
        current_good |= good_slot[p];
        current_basis |= basis[p];
        current_cfg_basis |= cfg_clean[p];
      end
      if (request_select[p]) begin
        request_active |= active_slot[p];
        request_good |= good_slot[p];
        request_basis |= basis[p];
      end
    end
    current_need_identity = |(need_identity & current_select);
    current_changed = |(structure_changed & current_select);
    current_apply = |(apply_pending & current_select);
    current_stale = |((stale | bank_lost) & current_select);
    spare = spare_slot(current_active, current_good);
    identity_taken = (state == T_HOUSE) && current_need_identity;
    apply_taken = (state == T_HOUSE) && !current_need_identity && !current_changed && current_apply;
  end

  assign request_ready = (state == T_IDLE);
  assign busy = (state != T_IDLE);

  // Regeneration and actuator writes
  dr_loop_job_t job;
  logic job_valid;
  logic job_ready;
  logic job_done;
  logic [P-1:0] job_done_path;
  logic job_refused;
  logic job_bank;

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
      .job_done_path(job_done_path),
      .job_refused  (job_refused),
      .job_bank     (job_bank),
      .coeff_write  (coeff_write),
      .coeff_path   (coeff_path),
      .coeff_index  (coeff_index),
      .coeff_value  (coeff_value),
      .dc_write     (dc_write),
      .dc_index     (dc_index),
      .dc_value     (dc_value),
      .scalar_valid (scalar_valid),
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

  // Requests, housekeeping and job chaining
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= T_IDLE;
      current <= '0;
      current_select <= P'(1);
      job_kind <= J_LOAD;
      house_return <= 1'b0;
      job <= '0;
      job_valid <= 1'b0;
      done <= 1'b0;
      refused <= 1'b0;
      fresh <= 1'b0;
      newer <= '0;
      identity_set <= '0;
      good_identity <= '0;
      good_valid <= '0;
      basis <= '0;
      stale <= '0;
      committed_bank <= '0;
      for (int p = 0; p < P; p++) begin
        active_slot[p] <= '0;
        good_slot[p]   <= '0;
      end
    end else begin
      done  <= 1'b0;
      fresh <= 1'b0;
      if (job_valid && job_ready) begin
        job_valid <= 1'b0;
      end

      unique case (state)
        T_IDLE: begin
          current <= request_path;
          current_select <= request_select;
          job <= '0;
          job.path <= request_path;
          job.basis <= request_basis;
          job.source_basis <= request_basis;
          job.step <= request_step;
          job.target <= spare_slot(request_active, request_good);
          house_return <= 1'b0;
          if (request_valid) begin
            unique case (request_op)
              DR_LOOP_SET_HOUSE: begin
                state <= T_HOUSE;
              end
              DR_LOOP_SET_ACCEPT: begin
                good_slot[request_path] <= active_slot[request_path];
                good_identity[request_path] <= identity_set[request_path];
                good_valid[request_path] <= 1'b1;
                newer[request_path] <= 1'b0;
                done <= 1'b1;
                refused <= 1'b0;
              end
              DR_LOOP_SET_ROLLBACK: begin
                newer[request_path] <= 1'b0;
                active_slot[request_path] <= good_slot[request_path];
                identity_set[request_path] <= good_identity[request_path];
                stale[request_path] <= 1'b1;
                job.load <= 1'b1;
                job.source <= request_good;
                job_kind <= J_LOAD;
                job_valid <= 1'b1;
                state <= T_JOB;
              end
              DR_LOOP_SET_IDENTITY: begin
                job.mode <= DR_LOOP_BUILD_IDENTITY;
                job_kind <= J_IDENTITY;
                job_valid <= 1'b1;
                state <= T_JOB;
              end
              default: begin
                job.mode <= DR_LOOP_BUILD_UPDATE;
                job.source <= request_active;
                job_kind <= J_UPDATE;
                job_valid <= 1'b1;
                state <= T_JOB;
              end
            endcase
          end
        end

        // Each housekeeping load comes back here until nothing is left. The
        // enables and protection are not looked at, because a visit that has
        // started always runs on. A bank made pending meanwhile refuses the
        // next load at its first request, which ends the visit.
        T_HOUSE: begin
          job <= '0;
          job.path <= current;
          job.target <= spare;
          house_return <= 1'b1;
          if (current_need_identity) begin
            job.mode <= DR_LOOP_BUILD_IDENTITY;
            job.basis <= current_cfg_basis;
            job.source_basis <= current_cfg_basis;
            job_kind <= J_IDENTITY;
            job_valid <= 1'b1;
            state <= T_JOB;
          end else if (current_changed) begin
            job.mode <= DR_LOOP_BUILD_COPY;
            job.source <= current_active;
            job.basis <= current_cfg_basis;
            job.source_basis <= current_basis;
            job_kind <= J_REMAP;
            job_valid <= 1'b1;
            state <= T_JOB;
          end else if (current_apply) begin
            job.mode <= DR_LOOP_BUILD_COPY;
            job.source <= slot_t'(SOFT_SLOT);
            job.basis <= current_basis;
            job.source_basis <= current_basis;
            job_kind <= J_APPLY;
            job_valid <= 1'b1;
            state <= T_JOB;
          end else if (current_stale) begin
            job.load <= 1'b1;
            job.source <= current_active;
            job.basis <= current_basis;
            job_kind <= J_LOAD;
            job_valid <= 1'b1;
            state <= T_JOB;
          end else begin
            done <= 1'b1;
            refused <= 1'b0;
            state <= T_IDLE;
          end
        end

        // Builds chain into the load that makes them active
        T_JOB: begin
          if (job_done) begin
            job.load   <= 1'b1;
            job.source <= job.target;
            job_valid  <= 1'b1;
            job_kind   <= J_LOAD;
            unique case (job_kind)
              J_IDENTITY, J_APPLY: begin
                fresh <= 1'b1;
              end
              J_REMAP: begin
                if (current_good != current_active) begin
                  job.load <= 1'b0;
                  job.source <= current_good;
                  job.target <= current_active;
                  job.source_basis <= current_basis;
                  job_kind <= J_REMAP_GOOD;
                end
              end
              J_REMAP_GOOD: begin
                job.source <= current_active;
              end
              J_UPDATE: begin
                job_kind <= J_LOAD_UPDATE;
              end
              J_LOAD_UPDATE: begin
                job_valid <= 1'b0;
                done <= 1'b1;
                refused <= job_refused;
                state <= T_IDLE;
              end
              default: begin
                job_valid <= 1'b0;
                if (house_return && !job_refused) begin
                  state <= T_HOUSE;
                end else begin
                  done <= 1'b1;
                  refused <= job_refused;
                  state <= T_IDLE;
                end
              end
            endcase
          end
        end

        default: state <= T_IDLE;
      endcase

      // Set registers of the path whose job has ended. The enable is the
      // registered copy of job_done for that path, because one job_done net
      // to every path's registers missed timing by most of a cycle.
      for (int p = 0; p < P; p++) begin
        if (job_done_path[p]) begin
          unique case (job_kind)
            J_IDENTITY: begin
              active_slot[p] <= job.target;
              good_slot[p] <= job.target;
              good_valid[p] <= 1'b1;
              newer[p] <= 1'b0;
              identity_set[p] <= 1'b1;
              good_identity[p] <= 1'b1;
              stale[p] <= 1'b1;
              basis[p] <= job.basis;
            end
            J_APPLY: begin
              active_slot[p] <= job.target;
              good_slot[p] <= job.target;
              good_valid[p] <= 1'b1;
              newer[p] <= 1'b0;
              identity_set[p] <= 1'b0;
              good_identity[p] <= 1'b0;
              stale[p] <= 1'b1;
            end
            J_REMAP: begin
              active_slot[p] <= job.target;
              if (good_slot[p] != active_slot[p]) begin
                good_slot[p] <= active_slot[p];
              end else begin
                good_slot[p] <= job.target;
                basis[p] <= job.basis;
                stale[p] <= 1'b1;
              end
            end
            J_REMAP_GOOD: begin
              basis[p] <= job.basis;
              stale[p] <= 1'b1;
            end
            J_LOAD_UPDATE: begin
              if (!job_refused) begin
                active_slot[p] <= job.source;
                newer[p] <= 1'b1;
                identity_set[p] <= 1'b0;
                committed_bank[p] <= job_bank;
              end
            end
            J_LOAD: begin
              if (!job_refused) begin
                stale[p] <= 1'b0;
                committed_bank[p] <= job_bank;
              end
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_request_idle :
  assert property (@(posedge clk) disable iff (!rst_n) request_valid |-> request_ready);

  a_build_spare_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job.load |-> job.target != active_slot[current]
      && (job.target != good_slot[current] || job_kind == J_REMAP_GOOD));

  a_current_select :
  assert property (@(posedge clk) disable iff (!rst_n) current_select == P'(1) << current);

  a_request_select :
  assert property (@(posedge clk) disable iff (!rst_n) request_select == P'(1) << request_path);

  a_done_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done |-> state == T_JOB && job_done_path == (P'(1) << current));

  // A request ends refused only through a refused load
  a_refused_by_load :
  assert property (@(posedge clk) disable iff (!rst_n) done && refused |-> $past(
      job_done && job_refused
  ));

  a_house_not_refused :
  assert property (@(posedge clk) disable iff (!rst_n) state == T_HOUSE |=> !(done && refused));

  a_build_not_soft :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job.load |-> job.target != slot_t'(SOFT_SLOT));

  for (genvar p = 0; p < P; p++) begin : g_path_checks
    a_identity_follows_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_slot[p] == good_slot[p] |-> identity_set[p] == good_identity[p]);

    a_slot_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        active_slot[p] != slot_t'(SOFT_SLOT) && good_slot[p] != slot_t'(SOFT_SLOT));
  end
`endif

endmodule
