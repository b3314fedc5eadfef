// Reciprocal square root of the clipper, one seed interval per cycle
module dr_clip_rsqrt_formal
  import dr_cfr_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] in_power
);

  localparam int unsigned FIRST = 32;
  localparam int unsigned LAST = 127;

  /* verilator lint_off PINCONNECTEMPTY */
  dr_clip_rsqrt dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_power      (in_power),
      .in_tag        (1'b0),
      .out_reciprocal(),
      .out_shift     (),
      .out_tag       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Seed interval of this cycle, 32 to 127 and round again
  logic [6:0] interval;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) interval <= 7'(FIRST);
    else interval <= interval == 7'(LAST) ? 7'(FIRST) : interval + 7'd1;
  end

  // The largest s with P * 4^s below 2^32, written out without the RTL's search
  logic [31:0] normalized;

  always_comb begin
    normalized = in_power;
    for (int s = 0; s < 16; s++) begin
      if (normalized < 32'h4000_0000) normalized = normalized << 2;
    end
  end

  always_comb begin
    if (in_power != '0) assume (normalized[31:25] == interval);
  end

endmodule
