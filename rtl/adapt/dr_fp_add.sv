// Pipelined adder for the solver float format
module dr_fp_add
  import dr_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  dr_float_t a,
    input  dr_float_t b,
    output logic      out_valid,
    output dr_float_t result,
    output logic      overflow
);

  localparam int unsigned SIG_W = DR_FLOAT_FRAC_W + 1;
  localparam int unsigned GUARD_W = 3;
  localparam int unsigned ALIGN_W = SIG_W + GUARD_W;
  localparam int unsigned SUM_W = ALIGN_W + 1;
  localparam int unsigned SHIFT_W = $clog2(SUM_W + 1);
  localparam int unsigned EXP_W = DR_FLOAT_EXP_W + 2;
  localparam int unsigned LATENCY = 4;

  typedef logic [DR_FLOAT_EXP_W+DR_FLOAT_FRAC_W-1:0] magnitude_t;

  // Stage 1: order by magnitude
  dr_float_t large_q1;
  dr_float_t small_q1;

  function automatic dr_float_t canonical(dr_float_t value);
    canonical = value;
    if (value.exponent == '0) begin
      canonical = '0;
    end
  endfunction

  always_ff @(posedge clk) begin
    if (magnitude_t'({a.exponent, a.fraction}) >= magnitude_t'({b.exponent, b.fraction})) begin
      large_q1 <= canonical(a);
      small_q1 <= canonical(b);
    end else begin
      large_q1 <= canonical(b);
      small_q1 <= canonical(a);
    end
  end

  // Stage 2: align the smaller operand, keeping a sticky bit
  logic [DR_FLOAT_EXP_W-1:0] exp_diff;
  logic [ALIGN_W-1:0] small_wide;
  logic [2*ALIGN_W-1:0] small_shifted;
  logic [ALIGN_W-1:0] small_aligned;
  logic [ALIGN_W-1:0] large_aligned_q2;
  logic [ALIGN_W-1:0] small_aligned_q2;
  logic [DR_FLOAT_EXP_W-1:0] exp_q2;
  logic sign_q2;
  logic subtract_q2;

  always_comb begin
    exp_diff = large_q1.exponent - small_q1.exponent;
    small_wide = (small_q1.exponent == '0) ? '0 : {1'b1, small_q1.fraction, GUARD_W'(0)};
    small_shifted = {small_wide, ALIGN_W'(0)} >> exp_diff;
    small_aligned = small_shifted[2*ALIGN_W-1:ALIGN_W];
    small_aligned[0] = small_aligned[0] | (|small_shifted[ALIGN_W-1:0]);
    if (exp_diff > DR_FLOAT_EXP_W'(ALIGN_W)) begin
      small_aligned = ALIGN_W'(small_wide != '0);
    end
  end

  always_ff @(posedge clk) begin
    large_aligned_q2 <= (large_q1.exponent == '0) ? '0 : {1'b1, large_q1.fraction, GUARD_W'(0)};
    small_aligned_q2 <= small_aligned;
    exp_q2 <= large_q1.exponent;
    sign_q2 <= large_q1.sign;
    subtract_q2 <= large_q1.sign ^ small_q1.sign;
  end

  // Stage 3: add or subtract, count leading zeros
  logic [SUM_W-1:0] sum;
  logic [SHIFT_W-1:0] leading_zeros;
  logic [SUM_W-1:0] sum_q3;
  logic [SHIFT_W-1:0] leading_zeros_q3;
  logic [DR_FLOAT_EXP_W-1:0] exp_q3;
  logic sign_q3;

  always_comb begin
    if (subtract_q2) begin
      sum = SUM_W'(large_aligned_q2) - SUM_W'(small_aligned_q2);
    end else begin
      sum = SUM_W'(large_aligned_q2) + SUM_W'(small_aligned_q2);
    end
    leading_zeros = SHIFT_W'(SUM_W);
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (sum[bit_index]) begin
        leading_zeros = SHIFT_W'(SUM_W - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    sum_q3 <= sum;
    leading_zeros_q3 <= leading_zeros;
    exp_q3 <= exp_q2;
    sign_q3 <= sign_q2;
  end

  // Stage 4: normalize, then round
  logic [ALIGN_W-1:0] normalized;
  logic signed [EXP_W-1:0] exp_norm;

  always_comb begin
    if (sum_q3[SUM_W-1]) begin
      normalized = sum_q3[SUM_W-1:1];
      normalized[0] = sum_q3[1] | sum_q3[0];
      exp_norm = EXP_W'(exp_q3) + EXP_W'(1);
    end else begin
      normalized = sum_q3[ALIGN_W-1:0] << (leading_zeros_q3 - SHIFT_W'(1));
      exp_norm   = EXP_W'(exp_q3) - EXP_W'(leading_zeros_q3) + EXP_W'(1);
    end
  end

  dr_fp_round u_round (
      .clk        (clk),
      .zero       (sum_q3 == '0),
      .sign       (sign_q3),
      .exponent   (exp_norm),
      .significand(normalized[ALIGN_W-1-:SIG_W]),
      .round_bit  (normalized[GUARD_W-1]),
      .sticky_bit (|normalized[GUARD_W-2:0]),
      .result     (result),
      .overflow   (overflow)
  );

  dr_delay #(
      .DEPTH(LATENCY),
      .RESET(1'b1)
  ) u_valid (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_valid),
      .out_data(out_valid)
  );

`ifndef SYNTHESIS
  // Every operation comes out exactly once, four cycles later, and zero is canonical
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY));
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && result.exponent == '0 |-> result == '0);
`endif

endmodule
