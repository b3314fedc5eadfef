// Signed integers to floats, rounded to nearest even, three stages
module dr_fp_from_int
  import dr_pkg::*;
#(
    parameter int unsigned IN_W  = DR_BFP_W,
    parameter int unsigned LANES = 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic      [LANES-1:0][IN_W-1:0] in_value,
    output logic                            out_valid,
    output dr_float_t [LANES-1:0]           out_value,
    output logic                            busy
);

  localparam int unsigned SIG_W = DR_FLOAT_FRAC_W + 1;
  localparam int unsigned LZ_W = $clog2(IN_W + 1);
  localparam int unsigned LATENCY = 3;

  typedef struct packed {
    logic            sign;
    logic [IN_W-1:0] magnitude;
  } signed_part_t;

  typedef struct packed {
    logic            sign;
    logic            zero;
    logic [LZ_W-1:0] leading_zeros;
    logic [IN_W-1:0] normalized;
  } normal_part_t;

  if (IN_W < SIG_W + 2) begin : g_width_check
    $error("dr_fp_from_int needs a guard bit below the significand");
  end

  // Valid line
  logic [LATENCY-1:0] valid_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_line <= '0;
    else valid_line <= {valid_line[LATENCY-2:0], in_valid};
  end

  assign out_valid = valid_line[LATENCY-1];
  assign busy = |valid_line;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Sign and magnitude
    signed_part_t part_q1;

    always_ff @(posedge clk) begin
      part_q1.sign <= in_value[lane][IN_W-1];
      part_q1.magnitude <= in_value[lane][IN_W-1] ? -in_value[lane] : in_value[lane];
    end

    // Leading zeros and shift
    normal_part_t part_q2;
    logic [LZ_W-1:0] leading_zeros;

    always_comb begin
      leading_zeros = LZ_W'(IN_W);
      for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
        if (part_q1.magnitude[bit_index]) leading_zeros = LZ_W'(IN_W - 1 - bit_index);
      end
    end

    always_ff @(posedge clk) begin
      part_q2.sign <= part_q1.sign;
      part_q2.zero <= (part_q1.magnitude == '0);
      part_q2.leading_zeros <= leading_zeros;
      part_q2.normalized <= part_q1.magnitude << leading_zeros;
    end

    // Round and pack
    logic [SIG_W:0] rounded;
    logic round_bit;
    logic sticky_bit;

    assign round_bit = part_q2.normalized[IN_W-1-SIG_W];
    assign sticky_bit = |part_q2.normalized[IN_W-2-SIG_W:0];
    assign rounded = {1'b0, part_q2.normalized[IN_W-1-:SIG_W]}
        + (SIG_W + 1)'(round_bit && (sticky_bit || part_q2.normalized[IN_W-SIG_W]));

    always_ff @(posedge clk) begin
      out_value[lane].sign <= part_q2.sign;
      out_value[lane].exponent <= DR_FLOAT_EXP_W'(DR_FLOAT_BIAS + IN_W - 1
          - 32'(part_q2.leading_zeros) + 32'(rounded[SIG_W]));
      out_value[lane].fraction <= rounded[SIG_W] ? '0 : rounded[DR_FLOAT_FRAC_W-1:0];
      if (part_q2.zero) out_value[lane] <= '0;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> busy);
`endif

endmodule
