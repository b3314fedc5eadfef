// Round to nearest even, pack and range check, the last stage of the solver float units
module dr_fp_round
  import dr_pkg::*;
#(
    localparam int unsigned SIG_W = DR_FLOAT_FRAC_W + 1,
    localparam int unsigned EXP_W = DR_FLOAT_EXP_W + 2
) (
    input  logic                    clk,
    input  logic                    zero,
    input  logic                    sign,
    input  logic signed [EXP_W-1:0] exponent,
    input  logic        [SIG_W-1:0] significand,
    input  logic                    round_bit,
    input  logic                    sticky_bit,
    output dr_float_t               result,
    output logic                    overflow
);

  localparam logic [DR_FLOAT_EXP_W-1:0] EXP_MAX = '1;

  logic [SIG_W:0] sig_rounded;
  logic signed [EXP_W-1:0] exp_final;
  dr_float_t packed_result;
  logic packed_overflow;

  // Nearest even
  always_comb begin
    sig_rounded = {1'b0, significand} + (SIG_W + 1)'(round_bit && (sticky_bit || significand[0]));
    exp_final = sig_rounded[SIG_W] ? exponent + EXP_W'(1) : exponent;

    packed_overflow = 1'b0;
    packed_result.sign = sign;
    packed_result.exponent = exp_final[DR_FLOAT_EXP_W-1:0];
    packed_result.fraction = sig_rounded[SIG_W] ? '0 : sig_rounded[DR_FLOAT_FRAC_W-1:0];
    if (zero || exp_final < EXP_W'(1)) begin
      packed_result = '0;
    end else if (exp_final > EXP_W'(EXP_MAX)) begin
      packed_result.exponent = EXP_MAX;
      packed_result.fraction = '1;
      packed_overflow = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    result   <= packed_result;
    overflow <= packed_overflow;
  end

`ifndef SYNTHESIS
  // Zero is canonical and an overflow saturates
  assert property (@(posedge clk) packed_result.exponent == '0 |-> packed_result == '0);
  assert property (@(posedge clk)
                   packed_overflow |-> packed_result.exponent == EXP_MAX && &packed_result.fraction);
`endif

endmodule
