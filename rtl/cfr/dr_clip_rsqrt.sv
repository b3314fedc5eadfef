// Short reciprocal square root of the clipper.
// We normalize P by whole bit pairs, look up a 10-bit seed from the top seven
// bits and take one Newton step. Every rounding in the step goes the way that
// makes the result smaller, so out_reciprocal * 2^(out_shift - 30) never
// exceeds 1/sqrt(P), and it falls short by less than 2e-4 of it.
module dr_clip_rsqrt
  import dr_cfr_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [                    31:0] in_power,
    input  tag_t                            in_tag,
    output logic [DR_CLIP_RECIPROCAL_W-1:0] out_reciprocal,
    output logic [                     3:0] out_shift,
    output tag_t                            out_tag
);

  localparam int unsigned LATENCY = DR_CLIP_RSQRT_LATENCY;
  localparam int unsigned SEED_W = 10;
  localparam int unsigned TOP_W = 16;
  localparam int unsigned SQUARE_W = 17;
  localparam int unsigned FACTOR_W = 18;
  localparam logic [FACTOR_W:0] THREE = 19'(3 * (1 << 16));

  tag_t       tag_pipe  [LATENCY];
  logic [3:0] shift_pipe[LATENCY];

  always_ff @(posedge clk) begin
    tag_pipe[0] <= in_tag;
    for (int i = 1; i < LATENCY; i++) begin
      tag_pipe[i]   <= tag_pipe[i-1];
      shift_pipe[i] <= shift_pipe[i-1];
    end
  end

  // Leading bit pair
  logic [ 3:0] pair_shift;
  logic [31:0] power_1;

  always_comb begin
    pair_shift = 4'd15;
    for (int i = 0; i < 16; i++) begin
      if (in_power[2*i+:2] != 2'b00) pair_shift = 4'(15 - i);
    end
  end

  always_ff @(posedge clk) begin
    power_1       <= in_power;
    shift_pipe[0] <= pair_shift;
  end

  // Normalize, only the top 15 bits of P' are needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [14:0] norm_2;

  assign normalized = power_1 << {shift_pipe[0], 1'b0};

  always_ff @(posedge clk) norm_2 <= normalized[31:17];

  // Seed, and P' rounded up to 15 bits
  logic [SEED_W-1:0] seed_value;
  logic [SEED_W-1:0] seed_3;
  logic [ TOP_W-1:0] top_3;

  dr_clip_seed u_seed (
      .index(norm_2[14:8]),
      .seed (seed_value)
  );

  always_ff @(posedge clk) begin
    seed_3 <= seed_value;
    top_3  <= TOP_W'(norm_2) + TOP_W'(1);
  end

  // Seed squared, rounded up
  logic [2*SEED_W-1:0] seed_square;
  logic [SQUARE_W-1:0] square_4;
  logic [  SEED_W-1:0] seed_4;
  logic [   TOP_W-1:0] top_4;

  assign seed_square = seed_3 * seed_3;

  always_ff @(posedge clk) begin
    square_4 <= SQUARE_W'((seed_square + 20'd15) >> 4);
    seed_4   <= seed_3;
    top_4    <= top_3;
  end

  // P' y0^2
  logic [      31:0] product_5;
  logic [SEED_W-1:0] seed_5;

  always_ff @(posedge clk) begin
    product_5 <= 32'(top_4 * square_4);
    seed_5    <= seed_4;
  end

  // Newton factor 3 - P' y0^2, the product rounded up
  logic [FACTOR_W-1:0] factor_6;
  logic [  SEED_W-1:0] seed_6;
  logic [  FACTOR_W:0] factor_wide;

  assign factor_wide = THREE - 19'((33'(product_5) + 33'd8191) >> 13);

  always_ff @(posedge clk) begin
    factor_6 <= FACTOR_W'(factor_wide);
    seed_6   <= seed_5;
  end

  // y1 = y0 (3 - P' y0^2) / 2
  logic [SEED_W+FACTOR_W-1:0] step;

  assign step = seed_6 * factor_6;

  always_ff @(posedge clk) out_reciprocal <= DR_CLIP_RECIPROCAL_W'(step >> 12);

  assign out_tag   = tag_pipe[LATENCY-1];
  assign out_shift = shift_pipe[LATENCY-1];

`ifndef SYNTHESIS
  logic [31:0] power_check[LATENCY];

  always_ff @(posedge clk) begin
    power_check[0] <= in_power;
    for (int i = 1; i < LATENCY; i++) power_check[i] <= power_check[i-1];
  end

  // The datapath has no reset, so the checks wait until it holds inputs from after reset
  logic [LATENCY:0] primed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) primed_q <= '0;
    else primed_q <= {primed_q[LATENCY-1:0], 1'b1};
  end

  logic [ 31:0] norm_check;
  logic [127:0] bound_check;

  assign norm_check  = power_check[LATENCY-1] << {out_shift, 1'b0};
  assign bound_check = 128'(out_reciprocal) * 128'(out_reciprocal) * 128'(norm_check);

  // Newton factor stays positive and below 2^18
  a_factor_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   primed_q[LATENCY-1] |-> !factor_wide[FACTOR_W])
  else $error("dr_clip_rsqrt: Newton factor out of range");

  // The result never exceeds 2^30 / sqrt(P')
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   primed_q[LATENCY] && norm_check != '0 |-> bound_check <= (128'd1 << 60))
  else $error("dr_clip_rsqrt: reciprocal above 1/sqrt(P)");
`endif

`ifdef FORMAL
  `include "dr_formal_reset.svh"

  logic [LATENCY-1:0][31:0] formal_power;
  logic [  LATENCY:0]       formal_primed;

  always_ff @(posedge clk) formal_power <= {formal_power[LATENCY-2:0], in_power};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) formal_primed <= '0;
    else formal_primed <= {formal_primed[LATENCY-1:0], 1'b1};
  end

  // We check against P' rounded up at bit 17, which covers every P' with the same top bits
  logic [31:0] formal_normalized;
  logic [15:0] formal_top;
  logic [31:0] formal_square;
  logic [47:0] formal_bound;

  assign formal_normalized = formal_power[LATENCY-1] << {out_shift, 1'b0};
  assign formal_top = 16'(formal_normalized[31:17]) + 16'd1;
  assign formal_square = 32'(out_reciprocal) * 32'(out_reciprocal);
  assign formal_bound = 48'(formal_square) * 48'(formal_top);

  f_normalized :
  assert property (@(posedge clk)
    !rst_n || !formal_primed[LATENCY] || formal_power[LATENCY-1] == '0 ||
    (formal_normalized[31:30] != 2'b00 &&
     (formal_normalized >> {out_shift, 1'b0}) == formal_power[LATENCY-1]));

  f_reciprocal_bound :
  assert property (@(posedge clk)
    !rst_n || !formal_primed[LATENCY] || formal_power[LATENCY-1] == '0 ||
    formal_bound <= (48'd1 << 43));
`endif

endmodule
