// Pipelined multiplier for the solver float format
module dr_fp_mul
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
  localparam int unsigned HALF_W = SIG_W / 2;
  localparam int unsigned PROD_W = 2 * SIG_W;
  localparam int unsigned EXP_SUM_W = DR_FLOAT_EXP_W + 2;
  localparam int unsigned LATENCY = 4;

  // Stage 1: partial products on 12-bit halves
  logic [SIG_W-1:0] sig_a;
  logic [SIG_W-1:0] sig_b;
  logic [2*HALF_W-1:0] part_hh_q;
  logic [2*HALF_W-1:0] part_hl_q;
  logic [2*HALF_W-1:0] part_lh_q;
  logic [2*HALF_W-1:0] part_ll_q;
  logic signed [EXP_SUM_W-1:0] exp_q1;
  logic sign_q1;
  logic zero_q1;

  assign sig_a = {1'b1, a.fraction};
  assign sig_b = {1'b1, b.fraction};

  always_ff @(posedge clk) begin
    part_hh_q <= sig_a[SIG_W-1:HALF_W] * sig_b[SIG_W-1:HALF_W];
    part_hl_q <= sig_a[SIG_W-1:HALF_W] * sig_b[HALF_W-1:0];
    part_lh_q <= sig_a[HALF_W-1:0] * sig_b[SIG_W-1:HALF_W];
    part_ll_q <= sig_a[HALF_W-1:0] * sig_b[HALF_W-1:0];
    exp_q1 <= EXP_SUM_W'(a.exponent) + EXP_SUM_W'(b.exponent) - EXP_SUM_W'(DR_FLOAT_BIAS);
    sign_q1 <= a.sign ^ b.sign;
    zero_q1 <= (a.exponent == '0) || (b.exponent == '0);
  end

  // Stage 2: middle terms
  logic [2*HALF_W:0] middle_q2;
  logic [4*HALF_W-1:0] outer_q2;
  logic signed [EXP_SUM_W-1:0] exp_q2;
  logic sign_q2;
  logic zero_q2;

  always_ff @(posedge clk) begin
    middle_q2 <= (2 * HALF_W + 1)'(part_hl_q) + (2 * HALF_W + 1)'(part_lh_q);
    outer_q2 <= {part_hh_q, part_ll_q};
    exp_q2 <= exp_q1;
    sign_q2 <= sign_q1;
    zero_q2 <= zero_q1;
  end

  // Stage 3: full product
  logic [PROD_W-1:0] product_q3;
  logic signed [EXP_SUM_W-1:0] exp_q3;
  logic sign_q3;
  logic zero_q3;

  always_ff @(posedge clk) begin
    product_q3 <= outer_q2 + (PROD_W'(middle_q2) << HALF_W);
    exp_q3 <= exp_q2;
    sign_q3 <= sign_q2;
    zero_q3 <= zero_q2;
  end

  // Stage 4: normalize, then round
  logic [SIG_W-1:0] sig_norm;
  logic round_bit;
  logic sticky_bit;
  logic signed [EXP_SUM_W-1:0] exp_norm;

  always_comb begin
    if (product_q3[PROD_W-1]) begin
      sig_norm   = product_q3[PROD_W-1-:SIG_W];
      round_bit  = product_q3[SIG_W-1];
      sticky_bit = |product_q3[SIG_W-2:0];
      exp_norm   = exp_q3 + EXP_SUM_W'(1);
    end else begin
      sig_norm   = product_q3[PROD_W-2-:SIG_W];
      round_bit  = product_q3[SIG_W-2];
      sticky_bit = |product_q3[SIG_W-3:0];
      exp_norm   = exp_q3;
    end
  end

  dr_fp_round u_round (
      .clk        (clk),
      .zero       (zero_q3),
      .sign       (sign_q3),
      .exponent   (exp_norm),
      .significand(sig_norm),
      .round_bit  (round_bit),
      .sticky_bit (sticky_bit),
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
