// Pivot floor test and 1 / sqrt(pivot) for dr_solve through dr_rsqrt
module dr_solve_pivot
  import dr_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      check,
    input  dr_float_t pivot,
    input  dr_float_t floor_absolute,
    output logic      fail,
    output logic      out_valid,
    output dr_float_t inverse
);

  localparam int unsigned EXP_W = DR_FLOAT_EXP_W + 2;
  localparam int unsigned ROOT_W = 24;

  typedef logic [DR_FLOAT_EXP_W-1:0] exponent_t;

  // Floor test
  always_comb begin
    fail = (pivot.exponent == '0) || pivot.sign || (!floor_absolute.sign
        && {pivot.exponent, pivot.fraction} <= {floor_absolute.exponent, floor_absolute.fraction});
  end

  // A float d = sig * 2^(E - 150) goes in as sig << 7 for odd E and sig << 8
  // for even E, so the input lies in [2^30, 2^32) and the power of two left
  // over is even, which makes its square root a shift.
  logic [31:0] power;
  logic in_valid;
  logic [ROOT_W-1:0] root;
  logic [3:0] shift;
  logic zero;
  exponent_t out_exponent;

  assign power = pivot.exponent[0] ? {2'b01, pivot.fraction, 7'd0} : {1'b1, pivot.fraction, 8'd0};
  assign in_valid = check && !fail;

  dr_rsqrt #(
      .tag_t(exponent_t)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_power (power),
      .in_tag   (pivot.exponent),
      .out_valid(out_valid),
      .out_y    (root),
      .out_shift(shift),
      .out_zero (zero),
      .out_tag  (out_exponent)
  );

  // 1/sqrt(d) = Y * 2^-38 * 2^h with h = (158 - E) / 2 for even E and
  // (157 - E) / 2 for odd E, and Y lies in (2^22, 2^23]
  logic [EXP_W-1:0] inverse_exp;

  always_comb begin
    inverse_exp  = EXP_W'((158 - 32'(out_exponent) - 32'(out_exponent[0])) >> 1) + EXP_W'(111);
    inverse.sign = 1'b0;
    if (root[ROOT_W-1]) begin
      inverse.exponent = DR_FLOAT_EXP_W'(inverse_exp + EXP_W'(1));
      inverse.fraction = root[ROOT_W-2:0];
    end else begin
      inverse.exponent = DR_FLOAT_EXP_W'(inverse_exp);
      inverse.fraction = {root[ROOT_W-3:0], 1'b0};
    end
  end

`ifndef SYNTHESIS
  // Inputs are already normalized, so dr_rsqrt never shifts
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> shift == '0 && !zero);
`endif

endmodule
