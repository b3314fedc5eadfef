// Magnitude bin of one sample, four cycles from sample to bin
module dr_dpd_bin
  import dr_pkg::*;
(
    input  logic                  clk,
    input  dr_iq_t                sample,
    output logic   [DR_BIN_W-1:0] bin
);

  localparam int unsigned BINS = 2 ** DR_BIN_W;
  localparam int unsigned SQUARE_W = 2 * DR_SAMPLE_W;
  localparam int unsigned EDGE_SHIFT = 16;
  localparam int unsigned COARSE_W = DR_POWER_W - EDGE_SHIFT;

  logic signed [SQUARE_W-1:0] square_i;
  logic signed [SQUARE_W-1:0] square_q;
  logic [COARSE_W-1:0] coarse_power;
  logic [BINS-1:1] above;

  // Squares
  always_ff @(posedge clk) begin
    square_i <= sample.i * sample.i;
    square_q <= sample.q * sample.q;
  end

  // Edge k is k^2 * 2^16, so only the upper half of the power is kept
  always_ff @(posedge clk) begin
    coarse_power <= COARSE_W'((DR_POWER_W'(square_i) + DR_POWER_W'(square_q)) >> EDGE_SHIFT);
  end

  always_ff @(posedge clk) begin
    for (int k = 1; k < BINS; k++) begin
      above[k] <= coarse_power >= COARSE_W'(k * k);
    end
  end

  // Thermometer to binary
  always_ff @(posedge clk) begin
    logic [DR_BIN_W-1:0] code;
    code = '0;
    for (int b = DR_BIN_W - 1; b >= 0; b--) begin
      if (above[code|(DR_BIN_W'(1)<<b)]) code = code | (DR_BIN_W'(1) << b);
    end
    bin <= code;
  end

endmodule
