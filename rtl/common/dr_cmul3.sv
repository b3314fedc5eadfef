// Complex product with three multipliers, exact at full precision. The
// operands are pre-added, multiplied and post-added in three register stages:
// re = br(ar + ai) - ai(br + bi) and im = br(ar + ai) + ar(bi - br).
module dr_cmul3 #(
    parameter  int unsigned A_W = 16,
    parameter  int unsigned B_W = 16,
    localparam int unsigned P_W = A_W + B_W + 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic signed [A_W-1:0] a_re,
    input  logic signed [A_W-1:0] a_im,
    input  logic signed [B_W-1:0] b_re,
    input  logic signed [B_W-1:0] b_im,
    output logic signed [P_W-1:0] p_re,
    output logic signed [P_W-1:0] p_im
);

  localparam int unsigned LATENCY = 3;
  localparam int unsigned K_W = A_W + B_W + 2;

  // Pre-add
  logic signed [  A_W:0] a_sum;
  logic signed [  B_W:0] b_diff;
  logic signed [  B_W:0] b_sum;
  logic signed [A_W-1:0] a_re_1;
  logic signed [A_W-1:0] a_im_1;
  logic signed [B_W-1:0] b_re_1;

  always_ff @(posedge clk) begin
    a_sum  <= (A_W + 1)'(a_re) + (A_W + 1)'(a_im);
    b_diff <= (B_W + 1)'(b_im) - (B_W + 1)'(b_re);
    b_sum  <= (B_W + 1)'(b_re) + (B_W + 1)'(b_im);
    a_re_1 <= a_re;
    a_im_1 <= a_im;
    b_re_1 <= b_re;
  end

  // Multiply
  logic signed [K_W-1:0] k_common;
  logic signed [K_W-1:0] k_im;
  logic signed [K_W-1:0] k_re;

  always_ff @(posedge clk) begin
    k_common <= K_W'(b_re_1 * a_sum);
    k_im     <= K_W'(a_re_1 * b_diff);
    k_re     <= K_W'(a_im_1 * b_sum);
  end

  // Post-add
  always_ff @(posedge clk) begin
    p_re <= P_W'(k_common - k_re);
    p_im <= P_W'(k_common + k_im);
  end

`ifndef SYNTHESIS
  // Direct four-multiplier product of the inputs LATENCY cycles back
  int unsigned           history;
  logic signed [A_W-1:0] a_re_past [LATENCY];
  logic signed [A_W-1:0] a_im_past [LATENCY];
  logic signed [B_W-1:0] b_re_past [LATENCY];
  logic signed [B_W-1:0] b_im_past [LATENCY];
  logic signed [P_W-1:0] direct_re;
  logic signed [P_W-1:0] direct_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= 0;
    end else if (history < LATENCY) begin
      history <= history + 1;
    end
  end

  always_ff @(posedge clk) begin
    a_re_past[0] <= a_re;
    a_im_past[0] <= a_im;
    b_re_past[0] <= b_re;
    b_im_past[0] <= b_im;
    for (int i = 1; i < LATENCY; i++) begin
      a_re_past[i] <= a_re_past[i-1];
      a_im_past[i] <= a_im_past[i-1];
      b_re_past[i] <= b_re_past[i-1];
      b_im_past[i] <= b_im_past[i-1];
    end
  end

  assign direct_re = P_W'(a_re_past[LATENCY-1] * b_re_past[LATENCY-1]) -
      P_W'(a_im_past[LATENCY-1] * b_im_past[LATENCY-1]);
  assign direct_im = P_W'(a_re_past[LATENCY-1] * b_im_past[LATENCY-1]) +
      P_W'(a_im_past[LATENCY-1] * b_re_past[LATENCY-1]);

  a_exact :
  assert property (@(posedge clk) disable iff (!rst_n) history == LATENCY && !$isunknown(
      {direct_re, direct_im}
  ) |-> p_re == direct_re && p_im == direct_im);
`endif

endmodule
