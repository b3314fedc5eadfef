// Idle-bank harness for dr_loop_regen: actuator banks as the interface
// specification describes them, and software that may commit or make a
// bank pending on any path whose lock is low
module dr_loop_regen_formal
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = '{
        paths: 2,
        carriers: 1,
        generators: 1,
        pulse_taps: 1,
        branches: 2,
        lut_bins: 128,
        coeffs: 32,
        capture_depth: 1024,
        memory_depth: 16,
        rx_chains: 0
    },
    localparam int unsigned P = CFG.paths
) (
    input logic clk,
    input logic rst_n,

    input logic         job_valid,
    input dr_loop_job_t job,
    input logic         coeff_write,
    input logic         dc_write,
    input dr_cfloat_t   value,
    input logic [4:0]   index,

    input logic [P-1:0] dpd_req_ready,
    input logic [P-1:0] software_commit,
    input logic [P-1:0] software_pending,
    input logic [P-1:0] software_bank,
    input logic         frame_strobe
);

  logic job_ready;
  logic job_done;
  logic job_refused;
  logic job_bank;
  logic [P-1:0] dpd_req_valid;
  dr_dpd_req_t dpd_req;
  logic [P-1:0] dpd_rsp_valid;
  dr_dpd_rsp_t [P-1:0] dpd_rsp;
  logic [P-1:0] dpd_lock;
  dr_dpd_status_t [P-1:0] dpd_status;
  logic scalar_done;
  dr_cfloat_t scalar_result;

  /* verilator lint_off PINCONNECTEMPTY */
  dr_loop_regen #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid && job.path < P),
      .job_ready    (job_ready),
      .job          (job),
      .job_done     (job_done),
      .job_refused  (job_refused),
      .job_bank     (job_bank),
      .coeff_write  (coeff_write && !job_valid),
      .coeff_path   ('0),
      .coeff_index  (index),
      .coeff_value  (value),
      .dc_write     (dc_write),
      .dc_index     (index),
      .dc_value     (value),
      .scalar_valid (1'b0),
      .scalar_a     (value),
      .scalar_b     (value),
      .scalar_c     (value),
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
  /* verilator lint_on PINCONNECTEMPTY */

  // Actuator bank state
  logic [P-1:0] active_bank;
  logic [P-1:0][1:0] bank_valid;
  logic [P-1:0][1:0] bank_pending;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      dpd_status[p].active_bank  = active_bank[p];
      dpd_status[p].bank_valid   = bank_valid[p];
      dpd_status[p].bank_pending = bank_pending[p];
    end
  end

  logic [P-1:0] refused;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      unique case (dpd_req.op)
        DR_DPD_OP_LUT, DR_DPD_OP_STRUCT:
        refused[p] = dpd_req.bank == active_bank[p] || bank_pending[p][dpd_req.bank];
        DR_DPD_OP_COMMIT:
        refused[p] = dpd_req.bank == active_bank[p] || !bank_valid[p][dpd_req.bank]
            || bank_pending[p] != '0;
        default: refused[p] = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank <= '0;
      bank_valid <= '0;
      bank_pending <= '0;
      dpd_rsp_valid <= '0;
      dpd_rsp <= '0;
    end else begin
      dpd_rsp_valid <= '0;
      for (int p = 0; p < P; p++) begin
        // The loop's request
        if (dpd_req_valid[p] && dpd_req_ready[p]) begin
          if (!refused[p]) begin
            unique case (dpd_req.op)
              DR_DPD_OP_LUT: bank_valid[p][dpd_req.bank] <= 1'b0;
              DR_DPD_OP_STRUCT: bank_valid[p][dpd_req.bank] <= 1'b1;
              default: active_bank[p] <= dpd_req.bank;
            endcase
          end
          dpd_rsp_valid[p] <= 1'b1;
          dpd_rsp[p].refused <= refused[p];
        end else if (!dpd_lock[p] && software_commit[p] && bank_pending[p] == '0) begin
          // Software requests pass only while the lock is low
          active_bank[p] <= software_bank[p];
        end else if (!dpd_lock[p] && software_pending[p] && bank_pending[p] == '0
            && software_bank[p] != active_bank[p]) begin
          bank_pending[p][software_bank[p]] <= 1'b1;
        end else if (frame_strobe && bank_pending[p] != '0) begin
          active_bank[p] <= bank_pending[p][1];
          bank_pending[p] <= '0;
        end
      end
    end
  end

  // Path of the load in progress, as the job named it
  logic [DR_PATH_W-1:0] job_path;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_path <= '0;
    end else if (job_valid && job.path < P && job_ready) begin
      job_path <= job.path;
    end
  end

  // Proofs start in reset
  logic formal_started = 1'b0;

  always_ff @(posedge clk) formal_started <= 1'b1;

  always_comb begin
    if (!formal_started) assume (!rst_n);
  end

  f_idle_bank :
  assert property (@(posedge clk)
    !rst_n || !(|dpd_req_valid) || dpd_req.op == DR_DPD_OP_COMMIT
    || dpd_req.bank != active_bank[job_path]);

  f_one_outstanding :
  assert property (@(posedge clk) !rst_n || !(|dpd_req_valid && |dpd_rsp_valid));

endmodule
