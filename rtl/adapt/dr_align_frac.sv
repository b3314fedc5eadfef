// Fractional delay search. The interpolator is applied to the correlations
// around the integer peak, which equals correlating against the interpolated
// observation, so the 64 candidate delays from half a sample before the peak
// to just under half a sample after it cost 768 multiply steps on two
// multipliers. The candidate with the largest |R|^2 (the earliest on a tie)
// wins. The tap table is shared with the stream interpolator.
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

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [DR_FRAC_LAG_W-1:0] candidate_t;

  typedef enum logic [2:0] {
    ST_IDLE,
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

  state_e state;
  candidate_t candidate;
  logic [TAP_INDEX_W-1:0] tap;

  // Common shift of the window
  logic [MAG_W-1:0] range_word;
  logic [SHIFT_W-1:0] top;
  logic [SHIFT_W-1:0] shift;

  logic [MAG_W-1:0] window_word;

  always_comb begin
    window_word = '0;
    for (int i = 0; i < WINDOW; i++) begin
      window_word = window_word | magnitude(acc_t'(window_re[i])) | magnitude(acc_t'(window_im[i]));
    end
    top = '0;
    for (int i = 0; i < MAG_W; i++) begin
      if (range_word[i]) top = SHIFT_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_RANGE) begin
      range_word <= window_word;
    end
    if (state == ST_SHIFT) begin
      shift <= (top > SHIFT_W'(NORM_TOP)) ? top - SHIFT_W'(NORM_TOP) : '0;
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
          if (start) state <= ST_RANGE;
        end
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

  always_ff @(posedge clk) begin
    f1_first <= (tap == '0);
    f1_last <= (tap == TAP_INDEX_W'(DR_ALIGN_TAPS - 1));
    f1_candidate <= candidate;
    f1_tap <= $signed(phase_taps[tap]);
    f1_re <= dr_real_t'(acc_t'(window_re[32'(tap)+32'(upper)]) >>> shift);
    f1_im <= dr_real_t'(acc_t'(window_im[32'(tap)+32'(upper)]) >>> shift);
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
  end

  // Products
  logic f3_valid;
  logic f3_first;
  logic f3_last;
  candidate_t f3_candidate;
  logic signed [PROD_W-1:0] f3_re;
  logic signed [PROD_W-1:0] f3_im;

  always_ff @(posedge clk) begin
    f3_first <= f2_first;
    f3_last <= f2_last;
    f3_candidate <= f2_candidate;
    f3_re <= (PROD_W'(f2_high_re) <<< LOW_W) + PROD_W'(f2_low_re);
    f3_im <= (PROD_W'(f2_high_im) <<< LOW_W) + PROD_W'(f2_low_im);
  end

  // Tap sums
  logic f4_valid;
  logic f4_last;
  candidate_t f4_candidate;
  sum_t f4_re;
  sum_t f4_im;

  always_ff @(posedge clk) begin
    if (f3_valid) begin
      f4_re <= f3_first ? SUM_W'(f3_re) : f4_re + SUM_W'(f3_re);
      f4_im <= f3_first ? SUM_W'(f3_im) : f4_im + SUM_W'(f3_im);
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

  assign re_high = LIMB_W'(m1_re >> LIMB_W);
  assign re_low  = m1_re[LIMB_W-1:0];
  assign im_high = LIMB_W'(m1_im >> LIMB_W);
  assign im_low  = m1_im[LIMB_W-1:0];

  always_ff @(posedge clk) begin
    m1_candidate <= f4_candidate;
    m1_re <= sum_magnitude(f4_re >>> METRIC_DROP);
    m1_im <= sum_magnitude(f4_im >>> METRIC_DROP);

    m2_candidate <= m1_candidate;
    m2_re_hh <= re_high * re_high;
    m2_re_hl <= re_high * re_low;
    m2_re_ll <= re_low * re_low;
    m2_im_hh <= im_high * im_high;
    m2_im_hl <= im_high * im_low;
    m2_im_ll <= im_low * im_low;

    m3_candidate <= m2_candidate;
    m3_hh <= (2 * LIMB_W + 1)'(m2_re_hh) + (2 * LIMB_W + 1)'(m2_im_hh);
    m3_hl <= (2 * LIMB_W + 1)'(m2_re_hl) + (2 * LIMB_W + 1)'(m2_im_hl);
    m3_ll <= (2 * LIMB_W + 1)'(m2_re_ll) + (2 * LIMB_W + 1)'(m2_im_ll);

    m4_candidate <= m3_candidate;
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

  // Best candidate
  metric_t best_metric;
  candidate_t best_candidate;

  assign drained = m4_valid && (m4_candidate == candidate_t'(PHASES - 1));

  always_ff @(posedge clk) begin
    if (m4_valid && (m4_candidate == '0 || m4_metric > best_metric)) begin
      best_metric    <= m4_metric;
      best_candidate <= m4_candidate;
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
`endif

endmodule
