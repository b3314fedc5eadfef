// Least-squares gain from the gain pass sums, on one float multiplier and one
// float adder. The reciprocal square roots are two Newton steps from the
// dr_rsqrt seed table, so the unit needs no divider and no root of its own.
// The steps run one after another, which costs a few hundred cycles once per
// alignment. The normalized gain is also handed out in fixed point.
module dr_align_gain
  import dr_pkg::*;
#(
    parameter int unsigned ACC_W   = 45,
    parameter int unsigned SHIFT_W = 6
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic       [  ACC_W-1:0] corr_re,
    input  logic       [  ACC_W-1:0] corr_im,
    input  logic       [  ACC_W-1:0] power,
    input  dr_float_t                ref_gain,
    output logic                     done,
    output logic                     failed,
    output dr_cfloat_t               gain,
    output dr_float_t                magnitude,
    output dr_real_t                 scale_re,
    output dr_real_t                 scale_im,
    output logic       [SHIFT_W-1:0] scale_shift
);

  localparam int unsigned SIG_W = DR_FLOAT_FRAC_W + 1;
  localparam int unsigned FIXED_DROP = SIG_W - DR_SAMPLE_W + 2;
  localparam int unsigned SHIFT_BASE = DR_FLOAT_BIAS + DR_FLOAT_FRAC_W - FIXED_DROP;
  localparam int unsigned SHIFT_MAX = 2 * DR_SAMPLE_W;
  localparam int unsigned SEED_W = 12;
  localparam int unsigned NEWTON_STEPS = 2;
  localparam int signed SEED_BIAS = 111;
  localparam int signed ROOT_BIAS = 158;
  localparam dr_float_t THREE_HALVES = 32'h3FC0_0000;

  typedef logic [DR_FLOAT_EXP_W-1:0] exponent_t;
  typedef logic signed [DR_FLOAT_EXP_W+1:0] wide_exponent_t;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_CONVERT,
    ST_SEED,
    ST_ROOT_SQUARE,
    ST_ROOT_SCALE,
    ST_ROOT_DIFF,
    ST_ROOT_UPDATE,
    ST_RECIP,
    ST_GAIN_RE,
    ST_GAIN_IM,
    ST_SQUARE_RE,
    ST_SQUARE_IM,
    ST_SUM,
    ST_MAGNITUDE,
    ST_FACTOR,
    ST_TARGET_RE,
    ST_TARGET_IM,
    ST_ALIGN,
    ST_FIXED
  } state_e;

  // Fixed-point part: sign * floor((floor(sig / 2^drop) + 2^9) / 2^10)
  function automatic dr_real_t fixed_part(dr_float_t value, exponent_t top);
    logic [SIG_W:0] aligned;
    aligned = {2'b01, value.fraction} >> (top - value.exponent);
    fixed_part = dr_real_t'((aligned + (SIG_W + 1)'(1 << (FIXED_DROP - 1))) >> FIXED_DROP);
    if (value.sign) fixed_part = -fixed_part;
    if (value.exponent == '0) fixed_part = '0;
  endfunction

  state_e state;
  logic issued;
  logic overflow;
  logic second_root;
  logic [$clog2(NEWTON_STEPS)-1:0] step;

  // Float units
  logic mul_issue;
  dr_float_t mul_a;
  dr_float_t mul_b;
  logic mul_valid;
  dr_float_t mul_result;
  logic mul_overflow;
  logic add_issue;
  dr_float_t add_a;
  dr_float_t add_b;
  logic add_valid;
  dr_float_t add_result;
  logic add_overflow;

  dr_float_t float_power;
  dr_float_t float_re;
  dr_float_t float_im;
  dr_float_t root_in;
  dr_float_t root;
  dr_float_t root_square;
  dr_float_t root_scaled;
  dr_float_t root_factor;
  dr_float_t half_scaled;
  dr_float_t recip;
  dr_float_t square_re;
  dr_float_t square_im;
  dr_float_t square_sum;
  dr_float_t factor;
  dr_cfloat_t target;
  exponent_t top;
  logic use_reference;
  logic fixed_fail;
  logic root_fail;

  assign use_reference = (ref_gain.exponent != '0);
  assign fixed_fail = failed || top >= exponent_t'(SHIFT_BASE) || top == '0;
  assign root_in = second_root ? square_sum : float_power;
  assign root_fail = (root_in.exponent == '0) || root_in.sign;

  // Integer to float, one sum per cycle in the order power, real, imaginary
  logic [1:0] convert_issue;
  logic [1:0] convert_take;
  logic convert_valid;
  logic [ACC_W-1:0] convert_in;
  dr_float_t convert_out;
  logic convert_busy;

  always_comb begin
    unique case (convert_issue)
      2'd0: convert_in = power;
      2'd1: convert_in = corr_re;
      default: convert_in = corr_im;
    endcase
  end

  dr_fp_from_int #(
      .IN_W (ACC_W),
      .LANES(1)
  ) u_convert (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (state == ST_CONVERT && convert_issue != 2'd3),
      .in_value (convert_in),
      .out_valid(convert_valid),
      .out_value(convert_out),
      .busy     (convert_busy)
  );

  // Seed: the float is taken as p * 2^(E - 158) or p * 2^(E - 157) with p in
  // [2^30, 2^32), as dr_rsqrt normalizes its input, and the table gives
  // 1/sqrt(p) at 2^-27
  logic [7:0] seed_index;
  logic [SEED_W-1:0] seed_value;
  dr_float_t seed;
  wide_exponent_t seed_exponent;

  assign seed_index = root_in.exponent[0] ? {2'b01, root_in.fraction[DR_FLOAT_FRAC_W-1-:6]}
      : {1'b1, root_in.fraction[DR_FLOAT_FRAC_W-1-:7]};
  assign seed_exponent = wide_exponent_t'(SEED_BIAS) + ((wide_exponent_t'(ROOT_BIAS)
      - wide_exponent_t'(root_in.exponent) - wide_exponent_t'(root_in.exponent[0])) >>> 1);
  assign seed = '{
          sign: 1'b0,
          exponent: exponent_t'(seed_exponent),
          fraction: {seed_value[SEED_W-2:0], (DR_FLOAT_FRAC_W - SEED_W + 1)'(0)}
      };

  dr_rsqrt_seed u_seed (
      .index(seed_index),
      .seed (seed_value)
  );

  // Half of m * y^2, exact, flushed to zero at the bottom of the range
  always_comb begin
    half_scaled = '{
        sign: !root_scaled.sign,
        exponent: root_scaled.exponent - 1'b1,
        fraction: root_scaled.fraction
    };
    if (root_scaled.exponent <= exponent_t'(1)) half_scaled = '0;
  end

  always_comb begin
    mul_issue = !issued;
    add_issue = 1'b0;
    mul_a     = root;
    mul_b     = root;
    add_a     = square_re;
    add_b     = square_im;
    case (state)
      ST_ROOT_SQUARE, ST_RECIP: begin
        mul_a = root;
        mul_b = root;
      end
      ST_ROOT_SCALE: begin
        mul_a = root_in;
        mul_b = root_square;
      end
      ST_ROOT_UPDATE: begin
        mul_a = root;
        mul_b = root_factor;
      end
      ST_GAIN_RE: begin
        mul_a = float_re;
        mul_b = recip;
      end
      ST_GAIN_IM: begin
        mul_a = float_im;
        mul_b = recip;
      end
      ST_SQUARE_RE: begin
        mul_a = gain.re;
        mul_b = gain.re;
      end
      ST_SQUARE_IM: begin
        mul_a = gain.im;
        mul_b = gain.im;
      end
      ST_MAGNITUDE: begin
        mul_a = square_sum;
        mul_b = root;
      end
      ST_FACTOR: begin
        mul_a = ref_gain;
        mul_b = root;
      end
      ST_TARGET_RE: begin
        mul_a = gain.re;
        mul_b = factor;
      end
      ST_TARGET_IM: begin
        mul_a = gain.im;
        mul_b = factor;
      end
      ST_ROOT_DIFF: begin
        mul_issue = 1'b0;
        add_issue = !issued;
        add_a     = THREE_HALVES;
        add_b     = half_scaled;
      end
      ST_SUM: begin
        mul_issue = 1'b0;
        add_issue = !issued;
      end
      default: mul_issue = 1'b0;
    endcase
  end

  dr_fp_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_issue),
      .a        (mul_a),
      .b        (mul_b),
      .out_valid(mul_valid),
      .result   (mul_result),
      .overflow (mul_overflow)
  );

  dr_fp_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (add_issue),
      .a        (add_a),
      .b        (add_b),
      .out_valid(add_valid),
      .result   (add_result),
      .overflow (add_overflow)
  );

  // Sequencer
  logic step_done;

  assign step_done = mul_valid || add_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      issued        <= 1'b0;
      overflow      <= 1'b0;
      failed        <= 1'b0;
      done          <= 1'b0;
      second_root   <= 1'b0;
      step          <= '0;
      convert_issue <= '0;
      convert_take  <= '0;
    end else begin
      done <= 1'b0;
      if (mul_issue || add_issue) issued <= 1'b1;
      if (step_done) issued <= 1'b0;
      if ((mul_valid && mul_overflow) || (add_valid && add_overflow)) overflow <= 1'b1;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state         <= ST_CONVERT;
            convert_issue <= '0;
            convert_take  <= '0;
            issued        <= 1'b0;
            overflow      <= 1'b0;
            failed        <= 1'b0;
            second_root   <= 1'b0;
          end
        end
        ST_CONVERT: begin
          if (convert_issue != 2'd3) convert_issue <= convert_issue + 1'b1;
          if (convert_valid) convert_take <= convert_take + 1'b1;
          if (convert_valid && convert_take == 2'd2) state <= ST_SEED;
        end
        ST_SEED: begin
          step <= '0;
          if (root_fail) begin
            failed <= 1'b1;
            state  <= ST_ALIGN;
          end else begin
            state <= ST_ROOT_SQUARE;
          end
        end
        ST_ROOT_SQUARE: if (step_done) state <= ST_ROOT_SCALE;
        ST_ROOT_SCALE:  if (step_done) state <= ST_ROOT_DIFF;
        ST_ROOT_DIFF:   if (step_done) state <= ST_ROOT_UPDATE;
        ST_ROOT_UPDATE: begin
          if (step_done) begin
            step <= step + 1'b1;
            if (step != $bits(step)'(NEWTON_STEPS - 1)) begin
              state <= ST_ROOT_SQUARE;
            end else begin
              state <= second_root ? ST_MAGNITUDE : ST_RECIP;
            end
          end
        end
        ST_RECIP:       if (step_done) state <= ST_GAIN_RE;
        ST_GAIN_RE:     if (step_done) state <= ST_GAIN_IM;
        ST_GAIN_IM:     if (step_done) state <= ST_SQUARE_RE;
        ST_SQUARE_RE:   if (step_done) state <= ST_SQUARE_IM;
        ST_SQUARE_IM:   if (step_done) state <= ST_SUM;
        ST_SUM: begin
          if (step_done) begin
            state       <= ST_SEED;
            second_root <= 1'b1;
          end
        end
        ST_MAGNITUDE:   if (step_done) state <= use_reference ? ST_FACTOR : ST_ALIGN;
        ST_FACTOR:      if (step_done) state <= ST_TARGET_RE;
        ST_TARGET_RE:   if (step_done) state <= ST_TARGET_IM;
        ST_TARGET_IM:   if (step_done) state <= ST_ALIGN;
        ST_ALIGN: begin
          state <= ST_FIXED;
          if (overflow) failed <= 1'b1;
        end
        ST_FIXED: begin
          state <= ST_IDLE;
          done  <= 1'b1;
          if (fixed_fail) failed <= 1'b1;
        end
        default:        state <= ST_IDLE;
      endcase
    end
  end

  // Operands and results. A failure clears every result, and the fixed-point
  // gain for the pair stream is made last.
  always_ff @(posedge clk) begin
    case (state)
      ST_CONVERT: begin
        gain      <= '0;
        magnitude <= '0;
        target    <= '0;
        if (convert_valid) begin
          unique case (convert_take)
            2'd0: float_power <= convert_out;
            2'd1: float_re <= convert_out;
            default: float_im <= convert_out;
          endcase
        end
      end
      ST_SEED:        root <= seed;
      ST_ROOT_SQUARE: if (mul_valid) root_square <= mul_result;
      ST_ROOT_SCALE:  if (mul_valid) root_scaled <= mul_result;
      ST_ROOT_DIFF:   if (add_valid) root_factor <= add_result;
      ST_ROOT_UPDATE: if (mul_valid) root <= mul_result;
      ST_RECIP:       if (mul_valid) recip <= mul_result;
      ST_GAIN_RE:     if (mul_valid) gain.re <= mul_result;
      ST_GAIN_IM:     if (mul_valid) gain.im <= mul_result;
      ST_SQUARE_RE:   if (mul_valid) square_re <= mul_result;
      ST_SQUARE_IM:   if (mul_valid) square_im <= mul_result;
      ST_SUM:         if (add_valid) square_sum <= add_result;
      ST_MAGNITUDE: begin
        if (mul_valid) begin
          magnitude <= mul_result;
          target    <= gain;
        end
      end
      ST_FACTOR:      if (mul_valid) factor <= mul_result;
      ST_TARGET_RE:   if (mul_valid) target.re <= mul_result;
      ST_TARGET_IM:   if (mul_valid) target.im <= mul_result;
      ST_ALIGN: begin
        top <= (target.re.exponent > target.im.exponent) ? target.re.exponent : target.im.exponent;
      end
      ST_FIXED: begin
        scale_re    <= fixed_part(target.re, top);
        scale_im    <= fixed_part(target.im, top);
        scale_shift <= SHIFT_W'(SHIFT_MAX);
        if (fixed_fail) begin
          scale_re  <= '0;
          scale_im  <= '0;
          gain      <= '0;
          magnitude <= '0;
        end else if (exponent_t'(SHIFT_BASE) - top < exponent_t'(SHIFT_MAX)) begin
          scale_shift <= SHIFT_W'(exponent_t'(SHIFT_BASE) - top);
        end
      end
      default:        ;
    endcase
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE);
  // The three sums come back before the converter could be reused
  assert property (@(posedge clk) disable iff (!rst_n) state != ST_CONVERT |-> !convert_busy);
  // One float operation is in flight at a time
  assert property (@(posedge clk) disable iff (!rst_n) !(mul_issue && add_issue));
  assert property (@(posedge clk) disable iff (!rst_n) issued |-> !(mul_issue || add_issue));
  // The seed table has its top bit set, and the seed exponent stays in range
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_SEED && !root_fail |-> seed_value[SEED_W-1]
      && seed_exponent > 0 && seed_exponent < (1 << DR_FLOAT_EXP_W));
`endif

endmodule
