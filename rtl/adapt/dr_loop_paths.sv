// Path bookkeeping of dr_loop: which paths may be visited, the round-robin
// pick, and the requests that wait for the loop's idle point.
module dr_loop_paths
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    localparam int unsigned P = CFG.paths
) (
    input logic clk,
    input logic rst_n,

    input logic                                             loop_enable,
    input logic           [DR_MAX_PATHS-1:0]                path_enable,
    input logic           [            31:0]                track_interval,
    /* verilator lint_off UNUSEDSIGNAL */
    input dr_path_cfg_t   [           P-1:0]                path_cfg,
    input dr_dpd_status_t [           P-1:0]                dpd_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [           P-1:0]                protect,
    input logic           [           P-1:0]                gain_change,
    input logic           [           P-1:0][DR_GAIN_W-1:0] gain_prev,
    input logic           [           P-1:0]                converged,
    input logic           [           P-1:0]                newer,

    input logic                 apply_request,
    input logic                 ref_gain_write,
    input logic [DR_PATH_W-1:0] command_path,

    input logic                 visit_end,
    input logic                 identity_taken,
    input logic                 apply_taken,
    input logic                 trip_taken,
    input logic                 rescale_taken,
    input logic [DR_PATH_W-1:0] taken_path,

    output logic [P-1:0] visit_allowed,
    output logic [P-1:0] need_identity,
    output logic [P-1:0] apply_pending,
    output logic [P-1:0][DR_GAIN_W-1:0] rescale_gain,
    output logic [P-1:0] rescale_pending,

    output logic                 next_found,
    output logic [DR_PATH_W-1:0] next_path,
    output logic                 trip_found,
    output logic [DR_PATH_W-1:0] trip_path,
    output logic                 rescale_found,
    output logic [DR_PATH_W-1:0] rescale_path
);

  typedef logic [DR_PATH_W-1:0] path_t;

  logic [P-1:0] adapt_enable;
  logic [P-1:0] adapt_enable_q;
  logic [P-1:0] protect_q;
  logic [P-1:0] trip_pending;
  logic [P-1:0] eligible;
  logic [31:0] visit_timer[P];
  path_t last_visit;

  // Eligibility. A visit starts only at a nonzero gain, because at zero the
  // observation is only receiver noise. visit_allowed leaves the gain out, so
  // the update of a capture taken before a cut still commits.
  always_comb begin
    for (int p = 0; p < P; p++) begin
      adapt_enable[p] = path_cfg[p].enable && path_cfg[p].dpd_enable && path_enable[p];
      visit_allowed[p] = adapt_enable[p] && loop_enable && !protect[p]
          && dpd_status[p].bank_pending == '0;
      eligible[p] = visit_allowed[p] && path_cfg[p].txout.gain != '0
          && (!converged[p] || visit_timer[p] >= track_interval);
    end
  end

  // Round robin from the path after the last visit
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

  // Lowest path first for the idle-point requests
  always_comb begin
    trip_found = 1'b0;
    trip_path = '0;
    rescale_found = 1'b0;
    rescale_path = '0;
    for (int p = P - 1; p >= 0; p--) begin
      if (trip_pending[p] && adapt_enable[p] && loop_enable && dpd_status[p].bank_pending == '0)
      begin
        trip_found = 1'b1;
        trip_path  = path_t'(p);
      end
      if (rescale_pending[p] && !gain_change[p]) begin
        rescale_found = 1'b1;
        rescale_path  = path_t'(p);
      end
    end
  end

  // Request flags and visit timers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_enable_q <= '0;
      protect_q <= '0;
      need_identity <= '0;
      apply_pending <= '0;
      trip_pending <= '0;
      rescale_pending <= '0;
      rescale_gain <= '0;
      last_visit <= path_t'(P - 1);
      for (int p = 0; p < P; p++) begin
        visit_timer[p] <= '0;
      end
    end else begin
      adapt_enable_q <= adapt_enable;
      protect_q <= protect;

      if (identity_taken) begin
        need_identity[taken_path] <= 1'b0;
      end
      if (apply_taken) begin
        apply_pending[taken_path] <= 1'b0;
      end
      if (trip_taken) begin
        trip_pending[taken_path] <= 1'b0;
      end
      if (rescale_taken) begin
        rescale_pending[taken_path] <= 1'b0;
      end
      if (visit_end) begin
        last_visit <= taken_path;
      end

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
        if (visit_end && taken_path == path_t'(p)) begin
          visit_timer[p] <= '0;
        end else if (visit_timer[p] != '1) begin
          visit_timer[p] <= visit_timer[p] + 32'd1;
        end
      end

      if (apply_request) begin
        apply_pending[command_path] <= 1'b1;
      end
      if (ref_gain_write) begin
        rescale_pending[command_path] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_pick_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) next_found |-> eligible[next_path]);

  a_taken_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (visit_end || identity_taken || apply_taken || trip_taken || rescale_taken)
      |-> 32'(taken_path) < P);
`endif

endmodule
