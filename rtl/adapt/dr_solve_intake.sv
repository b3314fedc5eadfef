// Block floating point entries to solver floats, three stages
module dr_solve_intake
  import dr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  dr_solve_op_e                  in_op,
    input  logic         [DR_COEFF_W-1:0] in_row,
    input  logic         [DR_COEFF_W-1:0] in_col,
    input  dr_bfp_t                       in_value,
    output logic                          out_valid,
    output logic                          out_vector,
    output logic         [DR_COEFF_W-1:0] out_row,
    output logic         [DR_COEFF_W-1:0] out_col,
    output dr_cfloat_t                    out_value,
    output logic                          busy
);

  localparam int unsigned SIG_W = DR_FLOAT_FRAC_W + 1;
  localparam int unsigned MAG_W = DR_BFP_W;
  localparam int unsigned LZ_W = $clog2(MAG_W) + 1;

  typedef struct packed {
    logic             sign;
    logic [MAG_W-1:0] magnitude;
  } signed_part_t;

  typedef struct packed {
    logic             sign;
    logic             zero;
    logic [LZ_W-1:0]  leading_zeros;
    logic [MAG_W-1:0] normalized;
  } normal_part_t;

  typedef struct packed {
    logic                  vector;
    logic [DR_COEFF_W-1:0] row;
    logic [DR_COEFF_W-1:0] col;
  } where_t;

  function automatic signed_part_t split_sign(logic signed [DR_BFP_W-1:0] value);
    split_sign.sign = value[DR_BFP_W-1];
    split_sign.magnitude = value[DR_BFP_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  function automatic normal_part_t normalize_part(signed_part_t part);
    normalize_part.sign = part.sign;
    normalize_part.zero = (part.magnitude == '0);
    normalize_part.leading_zeros = LZ_W'(MAG_W);
    for (int bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (part.magnitude[bit_index]) normalize_part.leading_zeros = LZ_W'(MAG_W - 1 - bit_index);
    end
    normalize_part.normalized = part.magnitude << normalize_part.leading_zeros;
  endfunction

  function automatic dr_float_t round_part(normal_part_t part);
    logic [SIG_W:0] rounded;
    logic round_bit;
    logic sticky_bit;
    round_bit = part.normalized[MAG_W-1-SIG_W];
    sticky_bit = |part.normalized[MAG_W-2-SIG_W:0];
    rounded = {1'b0, part.normalized[MAG_W-1-:SIG_W]}
        + (SIG_W + 1)'(round_bit && (sticky_bit || part.normalized[MAG_W-SIG_W]));
    round_part.sign = part.sign;
    round_part.exponent = DR_FLOAT_EXP_W'(DR_FLOAT_BIAS + MAG_W - 1 - 32'(part.leading_zeros)
        + 32'(rounded[SIG_W]));
    round_part.fraction = rounded[SIG_W] ? '0 : rounded[DR_FLOAT_FRAC_W-1:0];
    if (part.zero) round_part = '0;
  endfunction

  // Valid pipeline
  logic valid_q1;
  logic valid_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1  <= 1'b0;
      valid_q2  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_q1  <= in_valid;
      valid_q2  <= valid_q1;
      out_valid <= valid_q2;
    end
  end

  assign busy = valid_q1 || valid_q2 || out_valid;

  // Sign and magnitude; the imaginary part of a diagonal entry is dropped
  where_t where_q1;
  signed_part_t [1:0] part_q1;
  logic diagonal;

  assign diagonal = (in_op == DR_SOLVE_MATRIX) && (in_row == in_col);

  always_ff @(posedge clk) begin
    where_q1   <= '{vector: in_op == DR_SOLVE_VECTOR, row: in_row, col: in_col};
    part_q1[0] <= split_sign(in_value.re);
    part_q1[1] <= split_sign(diagonal ? '0 : in_value.im);
  end

  // Normalize
  where_t where_q2;
  normal_part_t [1:0] part_q2;

  always_ff @(posedge clk) begin
    where_q2   <= where_q1;
    part_q2[0] <= normalize_part(part_q1[0]);
    part_q2[1] <= normalize_part(part_q1[1]);
  end

  // Round
  always_ff @(posedge clk) begin
    out_vector <= where_q2.vector;
    out_row <= where_q2.row;
    out_col <= where_q2.col;
    out_value.re <= round_part(part_q2[0]);
    out_value.im <= round_part(part_q2[1]);
  end

`ifndef SYNTHESIS
  // Every entry comes out after exactly three cycles
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##3 out_valid);
`endif

endmodule
