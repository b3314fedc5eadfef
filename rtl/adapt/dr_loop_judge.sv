// Judgement and per-path records of dr_loop. It keeps each path's NMSE, last
// good NMSE, convergence run and G_ref, and measures both the NMSE of a
// capture and the G_ref rescale of a gain change on dr_loop_ratio. The verdict
// on a capture is registered with its NMSE, and the records move in the
// judgement step that follows.
module dr_loop_judge
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    localparam int unsigned P = CFG.paths
) (
    input logic clk,
    input logic rst_n,

    input logic      [P-1:0] current_select,
    input dr_float_t         nmse_margin,
    input dr_float_t         nmse_ceiling,
    input dr_float_t         nmse_target,
    input logic      [  7:0] converge_count,
    input logic      [P-1:0] newer,
    input logic      [P-1:0] identity_set,

    input logic                      ref_gain_write,
    input logic      [DR_PATH_W-1:0] ref_gain_path,
    input dr_float_t                 ref_gain_value,
    input logic                      fresh,
    input logic                      trip_taken,
    input logic      [DR_PATH_W-1:0] trip_path,
    input logic                      align_take,
    input dr_float_t                 align_magnitude,

    input  logic                                rescale_taken,
    input  logic [DR_PATH_W-1:0]                rescale_path,
    input  logic [DR_GAIN_W-1:0]                rescale_target,
    input  logic [        P-1:0][DR_GAIN_W-1:0] rescale_gain,
    input  logic                                rescaling,
    output logic                                rescale_done,

    input  logic                   measure_start,
    input  logic [DR_ENERGY_W-1:0] error_energy,
    input  logic [DR_ENERGY_W-1:0] reference_energy,
    input  logic                   measuring,
    output logic                   measure_done,
    input  logic                   judging,
    output logic                   diverged,
    output logic                   reload,
    output logic                   converge_event,

    output logic      [P-1:0] converged,
    output dr_float_t         nmse            [P],
    output dr_float_t         ref_gain        [P],
    output dr_float_t         ref_gain_current,

    output logic       scalar_start,
    output dr_cfloat_t scalar_a,
    output dr_cfloat_t scalar_b,
    input  logic       scalar_done,
    input  dr_cfloat_t scalar_result,

    output logic      root_valid,
    output dr_float_t root_value,
    input  logic      root_done,
    input  dr_float_t root_inverse
);

  localparam int unsigned RUN_W = 8;
  localparam dr_float_t FLOAT_MAX = '{sign: 1'b0, exponent: '1, fraction: '1};

  // Both operands are non-negative here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic float_below(dr_float_t a, dr_float_t b);
    float_below = {a.exponent, a.fraction} < {b.exponent, b.fraction};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef logic [DR_PATH_W-1:0] path_t;

  logic [P-1:0] rescaled;
  logic [RUN_W-1:0] below_run[P];
  dr_float_t good_nmse[P];
  dr_float_t measured;
  dr_float_t limit;
  logic [DR_GAIN_W-1:0] gain_new;

  // Records of the current path, selected one-hot
  logic current_newer;
  logic current_rescaled;
  logic current_identity;
  logic current_converged;
  logic [RUN_W-1:0] current_run;
  dr_float_t current_good_nmse;
  logic [DR_GAIN_W-1:0] gain_old;

  always_comb begin
    current_newer = |(newer & current_select);
    current_rescaled = |(rescaled & current_select);
    current_identity = |(identity_set & current_select);
    current_converged = |(converged & current_select);
    current_run = '0;
    current_good_nmse = '0;
    ref_gain_current = '0;
    gain_old = '0;
    for (int p = 0; p < P; p++) begin
      if (current_select[p]) begin
        current_run |= below_run[p];
        current_good_nmse |= good_nmse[p];
        ref_gain_current |= ref_gain[p];
        gain_old |= rescale_gain[p];
      end
    end
  end

  // Ratios on the regeneration MAC
  logic ratio_start;
  logic ratio_gain;
  logic ratio_busy;
  logic ratio_done;
  dr_float_t ratio;
  dr_float_t ratio_product;

  dr_loop_ratio u_ratio (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (ratio_start),
      .scale_ratio  (ratio_gain),
      .numerator    (ratio_gain ? DR_ENERGY_W'(gain_old) : error_energy),
      .denominator  (ratio_gain ? DR_ENERGY_W'(gain_new) : reference_energy),
      .scale        (ratio_gain ? ref_gain_current : current_good_nmse),
      .factor       (nmse_margin),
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

  assign measure_done = ratio_done;
  assign rescale_done = rescaling && (gain_old == '0 || gain_new == '0 || ratio_done);

  // Verdict on the active set from the capture's NMSE. It is formed from the
  // ratio outputs in the cycle they are taken and registered, because the
  // compares and the record selects feed the enables of every record.
  typedef struct packed {
    logic             diverged;
    logic             reload;
    logic             below_target;
    logic             converge;
    logic             converge_event;
    logic [RUN_W-1:0] run_next;
  } verdict_t;

  function automatic verdict_t judge(dr_float_t nmse_value, dr_float_t nmse_limit);
    logic judged_newer;
    logic above_ceiling;
    logic within_margin;
    logic [RUN_W-1:0] run_needed;
    // NMSE records from before a gain change do not hold at the new gain, so
    // the first judgement after a rescale never rolls back
    judged_newer = current_newer && !current_rescaled;
    above_ceiling = !float_below(nmse_value, nmse_ceiling);
    within_margin = !float_below(nmse_limit, nmse_value);
    judge.below_target = float_below(nmse_value, nmse_target);
    // Accept a set below the target whatever the margin says, because the
    // NMSE spread between captures near the noise floor exceeds the margin.
    judge.diverged = judged_newer && ((!within_margin && !judge.below_target) || above_ceiling);
    judge.reload = !judged_newer && above_ceiling && !current_identity;
    judge.run_next = (current_run == '1) ? current_run : current_run + RUN_W'(1);
    run_needed = (converge_count == '0) ? RUN_W'(1) : converge_count;
    judge.converge = judge.below_target && (judge.run_next >= run_needed);
    judge.converge_event = judge.converge && !current_converged;
  endfunction

  verdict_t verdict;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict <= '0;
    end else if (measuring && ratio_done) begin
      verdict <= judge(ratio, ratio_product);
    end
  end

  assign diverged = verdict.diverged;
  assign reload = verdict.reload;
  assign converge_event = verdict.converge_event;

  // Scalars of the ratios
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measured <= '0;
      limit <= '0;
      gain_new <= '0;
      ratio_start <= 1'b0;
      ratio_gain <= 1'b0;
    end else begin
      ratio_start <= 1'b0;
      if (rescale_taken) begin
        gain_new <= rescale_target;
      end
      if (measure_start) begin
        ratio_start <= 1'b1;
        ratio_gain  <= 1'b0;
      end
      if (measuring && ratio_done) begin
        measured <= ratio;
        limit <= ratio_product;
      end
      if (rescaling && gain_old != '0 && gain_new != '0 && !ratio_busy && !ratio_done
          && !ratio_start) begin
        ratio_start <= 1'b1;
        ratio_gain  <= 1'b1;
      end
    end
  end

  // Records. Later statements win where two steps meet on one path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      converged <= '0;
      rescaled  <= '0;
      for (int p = 0; p < P; p++) begin
        below_run[p] <= '0;
        nmse[p] <= '0;
        good_nmse[p] <= FLOAT_MAX;
        ref_gain[p] <= '0;
      end
    end else begin
      for (int p = 0; p < P; p++) begin
        if (ref_gain_write && ref_gain_path == path_t'(p)) begin
          ref_gain[p] <= ref_gain_value;
        end

        // A fresh identity or software set starts its judgement over
        if (fresh && current_select[p]) begin
          good_nmse[p] <= FLOAT_MAX;
          converged[p] <= 1'b0;
          below_run[p] <= '0;
        end

        if (rescale_taken && rescale_path == path_t'(p)) begin
          rescaled[p] <= 1'b1;
        end

        if (trip_taken && trip_path == path_t'(p) && newer[p]) begin
          converged[p] <= 1'b0;
          below_run[p] <= '0;
        end

        // G_ref comes from the first alignment unless software has set it
        if (align_take && current_select[p] && ref_gain[p] == '0 && !(ref_gain_write
            && ref_gain_path == path_t'(p))) begin
          ref_gain[p] <= align_magnitude;
        end

        if (judging && current_select[p]) begin
          nmse[p] <= measured;
          rescaled[p] <= 1'b0;
          if (verdict.diverged) begin
            converged[p] <= 1'b0;
            below_run[p] <= '0;
          end else if (verdict.reload) begin
            good_nmse[p] <= measured;
            converged[p] <= 1'b0;
            below_run[p] <= '0;
          end else begin
            good_nmse[p] <= measured;
            below_run[p] <= verdict.below_target ? verdict.run_next : '0;
            if (!verdict.below_target) begin
              converged[p] <= 1'b0;
            end else if (verdict.converge) begin
              converged[p] <= 1'b1;
            end
          end
        end

        // G_ref times old gain over new gain. A G_ref held at a zero old gain
        // is the zero of the cut or a value software wrote for the new gain,
        // so it is kept.
        if (rescaling && current_select[p] && gain_old != '0) begin
          if (gain_new == '0) begin
            ref_gain[p] <= '0;
          end else if (ratio_done) begin
            ref_gain[p] <= ratio_product;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_measure_alone :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {measure_start, measuring, judging, rescaling, align_take}
  ));

  a_one_current :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(current_select));

  // The records behind the verdict hold from the ratio to the judgement
  a_verdict_current :
  assert property (@(posedge clk) disable iff (!rst_n) judging |-> verdict == judge(
      measured, limit
  ));

  a_rescale_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rescale_taken |-> !trip_taken);
`endif

endmodule
