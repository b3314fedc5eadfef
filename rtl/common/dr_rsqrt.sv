// Pipelined reciprocal square root, one input per cycle with a fixed latency of
// 20 cycles. The input is normalized by whole bit pairs, a table seed is
// refined by two Newton steps, and the estimate is made exact by testing the
// squares of its neighbours against 2^76. out_y is the largest Y with
// Y^2 * (P << 2s) <= 2^76, so 1/sqrt(P) = Y * 2^(s - 38).
module dr_rsqrt #(
    parameter type tag_t = logic
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic [31:0] in_power,
    input  tag_t        in_tag,
    output logic        out_valid,
    output logic [23:0] out_y,
    output logic [ 3:0] out_shift,
    output logic        out_zero,
    output tag_t        out_tag
);

  localparam int unsigned LATENCY = 20;
  localparam logic [23:0] Y_MIN = 24'h40_0000;
  localparam logic [23:0] Y_MAX = 24'h80_0000;
  localparam logic [31:0] THREE_HALVES = 32'hC000_0000;
  localparam logic [63:0] TARGET = 64'h4000_0000_0000_0000;
  localparam int unsigned WINDOW = 5;
  localparam int signed WINDOW_LOW = -2;

  // Valid, tag and input flags ride along the whole pipeline
  logic       valid_pipe[LATENCY];
  tag_t       tag_pipe  [LATENCY];
  logic       zero_pipe [LATENCY];
  logic [3:0] shift_pipe[LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LATENCY; i++) begin
        valid_pipe[i] <= 1'b0;
      end
    end else begin
      valid_pipe[0] <= in_valid;
      for (int i = 1; i < LATENCY; i++) begin
        valid_pipe[i] <= valid_pipe[i-1];
      end
    end
  end

  logic [3:0] pair_shift;

  always_comb begin
    pair_shift = 4'd15;
    for (int i = 0; i < 16; i++) begin
      if (in_power[2*i+:2] != 2'b00) begin
        pair_shift = 4'(15 - i);
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_pipe[0]   <= in_tag;
    zero_pipe[0]  <= (in_power == '0);
    shift_pipe[0] <= pair_shift;
    for (int i = 1; i < LATENCY; i++) begin
      tag_pipe[i]   <= tag_pipe[i-1];
      zero_pipe[i]  <= zero_pipe[i-1];
      shift_pipe[i] <= shift_pipe[i-1];
    end
  end

  // Normalize
  logic [31:0] power_1;
  logic [31:0] norm_2;

  always_ff @(posedge clk) begin
    power_1 <= in_power;
    norm_2  <= power_1 << {shift_pipe[0], 1'b0};
  end

  // Seed
  logic [11:0] seed_value;
  logic [11:0] seed_3;
  logic [31:0] norm_3;

  dr_rsqrt_seed u_seed (
      .index(norm_2[31:24]),
      .seed (seed_value)
  );

  always_ff @(posedge clk) begin
    seed_3 <= seed_value;
    norm_3 <= norm_2;
  end

  // First Newton step, on the top 16 bits of P'
  /* verilator lint_off UNUSEDSIGNAL */
  logic [23:0] seed_square;
  logic [15:0] seed_square_4;
  logic [11:0] seed_4;
  logic [31:0] norm_4;
  logic [31:0] scaled_5;
  logic [11:0] seed_5;
  logic [31:0] norm_5;
  logic [31:0] factor;
  logic [15:0] factor_6;
  logic [11:0] seed_6;
  logic [31:0] norm_6;
  logic [27:0] first_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [16:0] first_7;
  logic [31:0] norm_7;
  logic [15:0] first_8;
  logic [31:0] norm_8;

  assign seed_square = seed_3 * seed_3;
  assign factor      = THREE_HALVES - scaled_5;
  assign first_wide  = seed_6 * factor_6;

  always_ff @(posedge clk) begin
    seed_square_4 <= seed_square[23:8];
    seed_4        <= seed_3;
    norm_4        <= norm_3;

    scaled_5      <= norm_4[31:16] * seed_square_4;
    seed_5        <= seed_4;
    norm_5        <= norm_4;

    factor_6      <= factor[31:16];
    seed_6        <= seed_5;
    norm_6        <= norm_5;

    first_7       <= first_wide[27:11];
    norm_7        <= norm_6;

    first_8       <= first_7[16] ? 16'hFFFF : first_7[15:0];
    norm_8        <= norm_7;
  end

  // Second Newton step, as a correction y * (2^62 - P' y^2) scaled down
  logic        [31:0] first_square_9;
  logic        [15:0] first_9;
  logic        [31:0] norm_9;
  logic        [31:0] part_hh_10;
  logic        [31:0] part_hl_10;
  logic        [31:0] part_lh_10;
  logic        [31:0] part_ll_10;
  logic        [15:0] first_10;
  logic        [31:0] norm_10;
  logic        [63:0] product_11;
  logic        [15:0] first_11;
  logic        [31:0] norm_11;
  logic        [63:0] error_wide;
  logic signed [15:0] error_12;
  logic        [15:0] first_12;
  logic        [31:0] norm_12;
  logic signed [32:0] step_13;
  logic        [15:0] first_13;
  logic        [31:0] norm_13;

  assign error_wide = TARGET - product_11;

  always_ff @(posedge clk) begin
    first_square_9 <= first_8 * first_8;
    first_9        <= first_8;
    norm_9         <= norm_8;

    part_hh_10     <= norm_9[31:16] * first_square_9[31:16];
    part_hl_10     <= norm_9[31:16] * first_square_9[15:0];
    part_lh_10     <= norm_9[15:0] * first_square_9[31:16];
    part_ll_10     <= norm_9[15:0] * first_square_9[15:0];
    first_10       <= first_9;
    norm_10        <= norm_9;

    product_11     <= {part_hh_10, part_ll_10} + {15'd0, 33'(part_hl_10) + 33'(part_lh_10), 16'd0};
    first_11       <= first_10;
    norm_11        <= norm_10;

    error_12       <= error_wide[50:35];
    first_12       <= first_11;
    norm_12        <= norm_11;

    step_13        <= error_12 * $signed({1'b0, first_12});
    first_13       <= first_12;
    norm_13        <= norm_12;
  end

  // Estimate, within one of the result
  logic signed [24:0] estimate_sum;
  logic        [23:0] estimate_14;
  logic        [31:0] norm_14;

  assign estimate_sum = $signed({2'b00, first_13, 7'd0}) + 25'(step_13 >>> 21);

  always_ff @(posedge clk) begin
    if (estimate_sum < $signed({1'b0, Y_MIN})) begin
      estimate_14 <= Y_MIN;
    end else if (estimate_sum > $signed({1'b0, Y_MAX})) begin
      estimate_14 <= Y_MAX;
    end else begin
      estimate_14 <= estimate_sum[23:0];
    end
    norm_14 <= norm_13;
  end

  // Q = Y P'
  logic [31:0] q_ll_15;
  logic [31:0] q_lh_15;
  logic [23:0] q_hl_15;
  logic [23:0] q_hh_15;
  logic [23:0] estimate_15;
  logic [31:0] norm_15;
  logic [55:0] q_16;
  logic [23:0] estimate_16;
  logic [31:0] norm_16;

  always_ff @(posedge clk) begin
    q_ll_15     <= estimate_14[15:0] * norm_14[15:0];
    q_lh_15     <= estimate_14[15:0] * norm_14[31:16];
    q_hl_15     <= estimate_14[23:16] * norm_14[15:0];
    q_hh_15     <= estimate_14[23:16] * norm_14[31:16];
    estimate_15 <= estimate_14;
    norm_15     <= norm_14;

    q_16        <= {q_hh_15, q_ll_15} + {7'd0, 33'(q_lh_15) + 33'(q_hl_15), 16'd0};
    estimate_16 <= estimate_15;
    norm_16     <= norm_15;
  end

  // Y^2 P' modulo 2^64
  logic [15:0] low;
  logic [ 7:0] high;
  logic [31:0] y_part_0_17;
  logic [31:0] y_part_1_17;
  logic [31:0] y_part_2_17;
  logic [15:0] y_part_3_17;
  logic [23:0] y_part_4_17;
  logic [23:0] y_part_5_17;
  logic [15:0] y_part_6_17;
  logic [55:0] q_17;
  logic [31:0] norm_17;
  logic [23:0] estimate_17;

  assign low  = estimate_16[15:0];
  assign high = estimate_16[23:16];

  always_ff @(posedge clk) begin
    y_part_0_17 <= low * q_16[15:0];
    y_part_1_17 <= low * q_16[31:16];
    y_part_2_17 <= low * q_16[47:32];
    y_part_3_17 <= 16'(low * q_16[55:48]);
    y_part_4_17 <= high * q_16[15:0];
    y_part_5_17 <= high * q_16[31:16];
    y_part_6_17 <= 16'(high * q_16[47:32]);
    q_17        <= q_16;
    norm_17     <= norm_16;
    estimate_17 <= estimate_16;
  end

  // Neighbour offsets 2dQ + d^2 P' for d from -2 to 2
  logic signed [63:0] offset_wide[WINDOW];
  logic signed [63:0] twice_q;
  logic signed [63:0] norm_wide;

  assign twice_q   = $signed({7'd0, q_17, 1'b0});
  assign norm_wide = $signed({32'd0, norm_17});

  always_comb begin
    offset_wide[0] = (norm_wide <<< 2) - (twice_q <<< 1);
    offset_wide[1] = norm_wide - twice_q;
    offset_wide[2] = '0;
    offset_wide[3] = norm_wide + twice_q;
    offset_wide[4] = (norm_wide <<< 2) + (twice_q <<< 1);
  end

  logic        [63:0] square_18;
  logic signed [63:0] offset_18   [WINDOW];
  logic        [23:0] estimate_18;

  always_ff @(posedge clk) begin
    square_18 <= ({y_part_2_17, y_part_0_17} +
                  {y_part_6_17, y_part_1_17, 16'd0}) +
                 ({y_part_3_17, 8'd0, y_part_4_17, 16'd0} +
                  {8'd0, y_part_5_17, 32'd0});
    offset_18 <= offset_wide;
    estimate_18 <= estimate_17;
  end

  // Neighbour Y + d fits when (Y + d)^2 P' <= 2^76, that is Y^2 P' + offset <= 2^76
  logic [WINDOW-1:0] fits_19;
  logic [      23:0] estimate_19;

  always_ff @(posedge clk) begin
    for (int k = 0; k < WINDOW; k++) begin
      fits_19[k] <= ($signed(square_18 + offset_18[k]) <= 0);
    end
    estimate_19 <= estimate_18;
  end

  // Largest fitting neighbour
  logic [23:0] result_y;

  always_comb begin
    result_y = estimate_19 - 24'd2;
    for (int k = 1; k < WINDOW; k++) begin
      if (fits_19[k]) begin
        result_y = estimate_19 + 24'(WINDOW_LOW + k);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (zero_pipe[LATENCY-2]) begin
      out_y <= Y_MAX;
    end else begin
      out_y <= result_y;
    end
  end

  assign out_valid = valid_pipe[LATENCY-1];
  assign out_tag   = tag_pipe[LATENCY-1];
  assign out_zero  = zero_pipe[LATENCY-1];
  assign out_shift = zero_pipe[LATENCY-1] ? 4'd0 : shift_pipe[LATENCY-1];

`ifndef SYNTHESIS
  // Newton factor stays near 2^31
  a_factor_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_pipe[5] && !zero_pipe[5] |-> factor_6 >= 16'h4000);

  // Second-step error fits the 16 bits kept
  a_error_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_pipe[10] && !zero_pipe[10] |-> $signed(
      error_wide
  ) >= -(64'sd1 <<< 50) && $signed(
      error_wide
  ) < (64'sd1 <<< 50));

  // The exact result lies inside the tested window
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_pipe[18] && !zero_pipe[18] |-> fits_19[0] && !fits_19[WINDOW-1]);

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));
`endif

endmodule
