// Fractional delay search. The interpolator is applied to the correlations
// and to the window energies of the observation around the integer peak,
// which equals working on the interpolated observation, so the 64 candidate
// delays from half a sample before the peak to just under half a sample after
// it cost 768 multiply steps. The candidate with the largest |R|^2 over the
// interpolated energy wins, compared by cross products in the solver float.
module dr_align_frac
  import dr_pkg::*;
#(
    parameter int unsigned ACC_W  = 45,
    parameter int unsigned WINDOW = 13
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                start,
    input  logic signed [     DR_LAG_W-1:0]                     peak_lag,
    input  logic        [       WINDOW-1:0][         ACC_W-1:0] window_re,
    input  logic        [       WINDOW-1:0][         ACC_W-1:0] window_im,
    input  logic        [       WINDOW-1:0][         ACC_W-1:0] window_energy,
    output logic                                                done,
    output logic signed [     DR_LAG_W-1:0]                     lag,
    output logic        [DR_FRAC_LAG_W-1:0]                     fraction,
    output logic        [DR_FRAC_LAG_W-1:0]                     phase,
    input  logic        [DR_ALIGN_TAPS-1:0][DR_ALIGN_TAP_W-1:0] phase_taps
);

  localparam int unsigned PHASES = 1 << DR_FRAC_LAG_W;
  localparam int unsigned HALF = PHASES / 2;
  localparam int unsigned MAG_W = ACC_W - 1;
  localparam int unsigned SHIFT_W = $clog2(MAG_W);
  localparam int unsigned NORM_TOP = 13;
  localparam int unsigned PROD_W = DR_SAMPLE_W + DR_ALIGN_TAP_W;
  localparam int unsigned LOW_W = DR_ALIGN_TAP_W - DR_SAMPLE_W;
  localparam int unsigned PART_PROD_W = 2 * DR_SAMPLE_W;
  localparam int unsigned LOW_PROD_W = DR_SAMPLE_W + LOW_W + 1;
  localparam int unsigned METRIC_DROP = 4;
  localparam int unsigned SUM_W = PROD_W + 4;
  localparam int unsigned MAG_SUM_W = SUM_W - 1;
  localparam int unsigned LIMB_W = 15;
  localparam int unsigned METRIC_W = 2 * MAG_SUM_W + 1;
  localparam int unsigned TAP_INDEX_W = $clog2(DR_ALIGN_TAPS);
  localparam int unsigned MIDDLE = WINDOW / 2;
  localparam int unsigned ONE_LOG2 = DR_ALIGN_TAP_W - 2;
  localparam int unsigned ENERGY_W = 64;
  localparam int unsigned CONVERT_LAT = 3;
  localparam int unsigned MUL_LAT = 4;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [DR_FRAC_LAG_W-1:0] candidate_t;
  typedef logic signed [ENERGY_W-1:0] energy_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_STEP,
    ST_RANGE,
    ST_SHIFT,
    ST_SCALE,
    ST_RUN,
    ST_DRAIN
  } state_e;

  function automatic logic [MAG_W-1:0] magnitude(acc_t value);
    magnitude = value[ACC_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  function automatic logic [MAG_SUM_W-1:0] sum_magnitude(sum_t value);
    sum_magnitude = value[SUM_W-1] ? MAG_SUM_W'(-value) : MAG_SUM_W'(value);
  endfunction

  // Floats as signed integers that order like their values
  function automatic logic signed [DR_FLOAT_EXP_W+DR_FLOAT_FRAC_W:0] order_key(dr_float_t value);
    logic [DR_FLOAT_EXP_W+DR_FLOAT_FRAC_W-1:0] body;
    body = (value.exponent == '0) ? '0 : {value.exponent, value.fraction};
    order_key = value.sign ? -$signed({1'b0, body}) : $signed({1'b0, body});
  endfunction

  state_e state;
  candidate_t candidate;
  logic [TAP_INDEX_W-1:0] tap;

  // Common shift of the window
  logic [MAG_W-1:0] range_word;
  logic [SHIFT_W-1:0] top;
  logic [SHIFT_W-1:0] shift;

  logic [MAG_W-1:0] window_word;

  // Energy steps from the middle lag, with their own shift
  acc_t [WINDOW-1:0] steps;
  logic [MAG_W-1:0] step_word;
  logic [MAG_W-1:0] step_range_word;
  logic [SHIFT_W-1:0] step_top;
  logic [SHIFT_W-1:0] step_shift;
  energy_t middle_energy;

  always_comb begin
    window_word = '0;
    step_word   = '0;
    for (int i = 0; i < WINDOW; i++) begin
      window_word = window_word | magnitude(acc_t'(window_re[i])) | magnitude(acc_t'(window_im[i]));
      step_word = step_word | magnitude(steps[i]);
    end
    top = '0;
    step_top = '0;
    for (int i = 0; i < MAG_W; i++) begin
      if (range_word[i]) top = SHIFT_W'(i);
      if (step_range_word[i]) step_top = SHIFT_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_STEP) begin
      for (int i = 0; i < WINDOW; i++) begin
        steps[i] <= acc_t'(window_energy[i]) - acc_t'(window_energy[MIDDLE]);
      end
    end
    if (state == ST_RANGE) begin
      range_word <= window_word;
      step_range_word <= step_word;
    end
    if (state == ST_SHIFT) begin
      shift <= (top > SHIFT_W'(NORM_TOP)) ? top - SHIFT_W'(NORM_TOP) : '0;
      step_shift <= (step_top > SHIFT_W'(NORM_TOP)) ? step_top - SHIFT_W'(NORM_TOP) : '0;
    end
    if (state == ST_SCALE) begin
      middle_energy <= (energy_t'(window_energy[MIDDLE]) <<< ONE_LOG2) >>> step_shift;
    end
  end

  // Sequencer over candidates and taps
  logic issue;
  logic drained;

  assign issue = (state == ST_RUN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= ST_IDLE;
      candidate <= '0;
      tap       <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) state <= ST_STEP;
        end
        ST_STEP:  state <= ST_RANGE;
        ST_RANGE: state <= ST_SHIFT;
        ST_SHIFT: state <= ST_SCALE;
        ST_SCALE: begin
          state     <= ST_RUN;
          candidate <= '0;
          tap       <= '0;
        end
        ST_RUN: begin
          tap <= tap + 1'b1;
          if (tap == TAP_INDEX_W'(DR_ALIGN_TAPS - 1)) begin
            candidate <= candidate + 1'b1;
            if (candidate == candidate_t'(PHASES - 1)) state <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (drained) state <= ST_IDLE;
        end
        default:  state <= ST_IDLE;
      endcase
    end
  end

  // Operand fetch: candidate c is the delay peak_lag - 1/2 + c/64
  logic upper;

  assign upper = candidate[DR_FRAC_LAG_W-1];
  assign phase = candidate + candidate_t'(HALF);


  logic f1_valid;
  logic f1_first;
  logic f1_last;
  candidate_t f1_candidate;
  logic signed [DR_ALIGN_TAP_W-1:0] f1_tap;
  dr_real_t f1_re;
  dr_real_t f1_im;
  dr_real_t f1_step;

  always_ff @(posedge clk) begin
    f1_first <= (tap == '0);
    f1_last <= (tap == TAP_INDEX_W'(DR_ALIGN_TAPS - 1));
    f1_candidate <= candidate;
    f1_tap <= $signed(phase_taps[tap]);
    f1_re <= dr_real_t'(acc_t'(window_re[32'(tap)+32'(upper)]) >>> shift);
    f1_im <= dr_real_t'(acc_t'(window_im[32'(tap)+32'(upper)]) >>> shift);
    f1_step <= dr_real_t'(steps[32'(tap)+32'(upper)] >>> step_shift);
  end

  // Partial products, the tap split into a signed top and a 4-bit bottom
  logic f2_valid;
  logic f2_first;
  logic f2_last;
  candidate_t f2_candidate;
  logic signed [PART_PROD_W-1:0] f2_high_re;
  logic signed [PART_PROD_W-1:0] f2_high_im;
  logic signed [LOW_PROD_W-1:0] f2_low_re;
  logic signed [LOW_PROD_W-1:0] f2_low_im;
  logic signed [PART_PROD_W-1:0] f2_high_step;
  logic signed [LOW_PROD_W-1:0] f2_low_step;
  logic signed [DR_SAMPLE_W-1:0] tap_high;
  logic signed [LOW_W:0] tap_low;

  assign tap_high = f1_tap[DR_ALIGN_TAP_W-1:LOW_W];
  assign tap_low  = {1'b0, f1_tap[LOW_W-1:0]};

  always_ff @(posedge clk) begin
    f2_first <= f1_first;
    f2_last <= f1_last;
    f2_candidate <= f1_candidate;
    f2_high_re <= tap_high * f1_re;
    f2_high_im <= tap_high * f1_im;
    f2_low_re <= tap_low * f1_re;
    f2_low_im <= tap_low * f1_im;
    f2_high_step <= tap_high * f1_step;
    f2_low_step <= tap_low * f1_step;
  end

  // Products
  logic f3_valid;
  logic f3_first;
  logic f3_last;
  candidate_t f3_candidate;
  logic signed [PROD_W-1:0] f3_re;
  logic signed [PROD_W-1:0] f3_im;
  logic signed [PROD_W-1:0] f3_step;

  always_ff @(posedge clk) begin
    f3_first <= f2_first;
    f3_last <= f2_last;
    f3_candidate <= f2_candidate;
    f3_re <= (PROD_W'(f2_high_re) <<< LOW_W) + PROD_W'(f2_low_re);
    f3_im <= (PROD_W'(f2_high_im) <<< LOW_W) + PROD_W'(f2_low_im);
    f3_step <= (PROD_W'(f2_high_step) <<< LOW_W) + PROD_W'(f2_low_step);
  end

  // Tap sums
  logic f4_valid;
  logic f4_last;
  candidate_t f4_candidate;
  sum_t f4_re;
  sum_t f4_im;
  sum_t f4_step;

  always_ff @(posedge clk) begin
    if (f3_valid) begin
      f4_re <= f3_first ? SUM_W'(f3_re) : f4_re + SUM_W'(f3_re);
      f4_im <= f3_first ? SUM_W'(f3_im) : f4_im + SUM_W'(f3_im);
      f4_step <= f3_first ? SUM_W'(f3_step) : f4_step + SUM_W'(f3_step);
      f4_candidate <= f3_candidate;
    end
  end

  // |R|^2 of the sums without their last four bits, from 15-bit limbs: a^2 = a1^2 2^30 + a1 a0 2^16 + a0^2
  logic m1_valid;
  logic m2_valid;
  logic m3_valid;
  logic m4_valid;
  candidate_t m1_candidate;
  candidate_t m2_candidate;
  candidate_t m3_candidate;
  candidate_t m4_candidate;
  logic [MAG_SUM_W-1:0] m1_re;
  logic [MAG_SUM_W-1:0] m1_im;
  logic [LIMB_W-1:0] re_high;
  logic [LIMB_W-1:0] re_low;
  logic [LIMB_W-1:0] im_high;
  logic [LIMB_W-1:0] im_low;
  logic [2*LIMB_W-1:0] m2_re_hh;
  logic [2*LIMB_W-1:0] m2_re_hl;
  logic [2*LIMB_W-1:0] m2_re_ll;
  logic [2*LIMB_W-1:0] m2_im_hh;
  logic [2*LIMB_W-1:0] m2_im_hl;
  logic [2*LIMB_W-1:0] m2_im_ll;
  logic [2*LIMB_W:0] m3_hh;
  logic [2*LIMB_W:0] m3_hl;
  logic [2*LIMB_W:0] m3_ll;
  metric_t m4_metric;
  energy_t m1_energy;
  energy_t m2_energy;
  energy_t m3_energy;
  energy_t m4_energy;

  assign re_high = LIMB_W'(m1_re >> LIMB_W);
  assign re_low  = m1_re[LIMB_W-1:0];
  assign im_high = LIMB_W'(m1_im >> LIMB_W);
  assign im_low  = m1_im[LIMB_W-1:0];

  always_ff @(posedge clk) begin
    m1_candidate <= f4_candidate;
    m1_re <= sum_magnitude(f4_re >>> METRIC_DROP);
    m1_im <= sum_magnitude(f4_im >>> METRIC_DROP);
    m1_energy <= middle_energy + energy_t'(f4_step);

    m2_candidate <= m1_candidate;
    m2_energy <= m1_energy;
    m2_re_hh <= re_high * re_high;
    m2_re_hl <= re_high * re_low;
    m2_re_ll <= re_low * re_low;
    m2_im_hh <= im_high * im_high;
    m2_im_hl <= im_high * im_low;
    m2_im_ll <= im_low * im_low;

    m3_candidate <= m2_candidate;
    m3_energy <= m2_energy;
    m3_hh <= (2 * LIMB_W + 1)'(m2_re_hh) + (2 * LIMB_W + 1)'(m2_im_hh);
    m3_hl <= (2 * LIMB_W + 1)'(m2_re_hl) + (2 * LIMB_W + 1)'(m2_im_hl);
    m3_ll <= (2 * LIMB_W + 1)'(m2_re_ll) + (2 * LIMB_W + 1)'(m2_im_ll);

    m4_candidate <= m3_candidate;
    m4_energy <= m3_energy;
    m4_metric <= (metric_t'(m3_hh) << (2 * LIMB_W)) + (metric_t'(m3_hl) << (LIMB_W + 1))
        + metric_t'(m3_ll);
  end

  // Valid flags

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
      f3_valid <= 1'b0;
      f4_valid <= 1'b0;
      f4_last  <= 1'b0;
      m1_valid <= 1'b0;
      m2_valid <= 1'b0;
      m3_valid <= 1'b0;
      m4_valid <= 1'b0;
    end else begin
      f1_valid <= issue;
      f2_valid <= f1_valid;
      f3_valid <= f2_valid;
      f4_valid <= f3_valid;
      f4_last  <= f3_valid && f3_last;
      m1_valid <= f4_valid && f4_last;
      m2_valid <= m1_valid;
      m3_valid <= m2_valid;
      m4_valid <= m3_valid;
    end
  end

  // Metric and energy to floats
  logic convert_valid;
  logic convert_busy;
  dr_float_t [1:0] converted;
  candidate_t convert_candidate;

  dr_fp_from_int #(
      .IN_W (ENERGY_W),
      .LANES(2)
  ) u_convert (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m4_valid),
      .in_value ({m4_energy, energy_t'(m4_metric)}),
      .out_valid(convert_valid),
      .out_value(converted),
      .busy     (convert_busy)
  );

  dr_delay #(
      .T    (candidate_t),
      .DEPTH(CONVERT_LAT)
  ) u_convert_candidate (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (m4_candidate),
      .out_data(convert_candidate)
  );

  // Cross products against the best so far
  dr_float_t best_metric;
  dr_float_t best_energy;
  candidate_t best_candidate;
  logic ahead_valid;
  logic behind_valid;
  dr_float_t ahead;
  dr_float_t behind;
  logic ahead_overflow;
  logic behind_overflow;
  candidate_t cross_candidate[MUL_LAT];
  dr_float_t cross_metric[MUL_LAT];
  dr_float_t cross_energy[MUL_LAT];

  dr_fp_mul u_ahead (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (convert_valid),
      .a        (converted[0]),
      .b        (best_energy),
      .out_valid(ahead_valid),
      .result   (ahead),
      .overflow (ahead_overflow)
  );

  dr_fp_mul u_behind (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (convert_valid),
      .a        (best_metric),
      .b        (converted[1]),
      .out_valid(behind_valid),
      .result   (behind),
      .overflow (behind_overflow)
  );

  always_ff @(posedge clk) begin
    cross_candidate[0] <= convert_candidate;
    cross_metric[0] <= converted[0];
    cross_energy[0] <= converted[1];
    for (int i = 1; i < MUL_LAT; i++) begin
      cross_candidate[i] <= cross_candidate[i-1];
      cross_metric[i] <= cross_metric[i-1];
      cross_energy[i] <= cross_energy[i-1];
    end
  end

  // Best candidate, the earliest on a tie
  candidate_t ready_candidate;

  assign ready_candidate = cross_candidate[MUL_LAT-1];
  assign drained = ahead_valid && (ready_candidate == candidate_t'(PHASES - 1));

  always_ff @(posedge clk) begin
    if (ahead_valid && (ready_candidate == '0 || order_key(ahead) > order_key(behind))) begin
      best_metric    <= cross_metric[MUL_LAT-1];
      best_energy    <= cross_energy[MUL_LAT-1];
      best_candidate <= ready_candidate;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= (state == ST_DRAIN) && drained;
    end
  end

  assign lag = best_candidate[DR_FRAC_LAG_W-1] ? peak_lag : peak_lag - DR_LAG_W'(1);
  assign fraction = best_candidate + candidate_t'(HALF);

`ifndef SYNTHESIS
  // The window is scaled so that no tap product can overflow the sum
  assert property (@(posedge clk) disable iff (!rst_n) m1_valid |-> m1_re < (1 << (2 * LIMB_W - 1)));
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE);
  // A candidate is settled before the next one reaches the cross products
  assert property (@(posedge clk) disable iff (!rst_n) convert_valid |-> !ahead_valid);
  // Candidate 0 is compared with whatever the best registers hold and is taken anyway
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_valid && ready_candidate != '0 |-> !ahead_overflow && !behind_overflow);
  assert property (@(posedge clk) disable iff (!rst_n) ahead_valid |-> behind_valid);
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_IDLE |-> !convert_busy);
  // The metric fits the converter, being below 2^59 with taps summing under 2^19 in magnitude
  assert property (@(posedge clk) disable iff (!rst_n) m4_valid |-> (m4_metric >> (ENERGY_W - 1)) == '0);
`endif

endmodule
