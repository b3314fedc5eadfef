// Power and magnitude bin of one sample, two cycles to the power and four to
// the bin
module dr_dpd_bin
  import dr_pkg::*;
(
    input  logic                    clk,
    input  dr_iq_t                  sample,
    output logic   [DR_POWER_W-1:0] power,
    output logic   [  DR_BIN_W-1:0] bin
);

  localparam int unsigned SQUARE_W = 2 * DR_SAMPLE_W;

  logic signed [SQUARE_W-1:0] square_i;
  logic signed [SQUARE_W-1:0] square_q;

  // Squares
  always_ff @(posedge clk) begin
    square_i <= sample.i * sample.i;
    square_q <= sample.q * sample.q;
  end

  always_ff @(posedge clk) begin
    power <= DR_POWER_W'(square_i) + DR_POWER_W'(square_q);
  end

  dr_dpd_bin_edges u_edges (
      .clk  (clk),
      .power(power),
      .bin  (bin)
  );

endmodule
