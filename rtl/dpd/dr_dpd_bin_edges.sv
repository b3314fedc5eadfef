// Magnitude bin of a power, two cycles from power to bin
module dr_dpd_bin_edges
  import dr_pkg::*;
(
    input  logic                  clk,
    input  logic [DR_POWER_W-1:0] power,
    output logic [  DR_BIN_W-1:0] bin
);

  localparam int unsigned BINS = 2 ** DR_BIN_W;
  localparam int unsigned EDGE_SHIFT = 16;
  localparam int unsigned COARSE_W = DR_POWER_W - EDGE_SHIFT;

  logic [COARSE_W-1:0] coarse_power;
  logic [BINS-1:1] above;

  // Edge k is k^2 * 2^16, so only the upper half of the power is compared
  assign coarse_power = power[DR_POWER_W-1:EDGE_SHIFT];

  logic unused_fine;
  assign unused_fine = ^power[EDGE_SHIFT-1:0];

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
