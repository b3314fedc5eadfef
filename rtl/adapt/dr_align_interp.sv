// Polyphase interpolator of the observation line, rounded to 16 bits
module dr_align_interp
  import dr_pkg::*;
#(
    parameter type tag_t = logic,
    parameter int unsigned TAP_W = 16
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  in_valid,
    input  dr_iq_t [DR_ALIGN_TAPS-1:0]            in_line,
    input  logic   [DR_ALIGN_TAPS-1:0][TAP_W-1:0] taps,
    input  tag_t                                  in_tag,
    output logic                                  out_valid,
    output dr_iq_t                                out_sample,
    output tag_t                                  out_tag
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned PROD_W = DR_SAMPLE_W + TAP_W;
  localparam int unsigned GROUPS = DR_ALIGN_TAPS / 4;
  localparam int unsigned SUM_W = PROD_W + 4;
  localparam int unsigned FRAC_W = TAP_W - 2;
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (FRAC_W - 1);

  // The last adder stage is written out for three groups
  if (GROUPS != 3) begin : g_groups
    $error("dr_align_interp expects 12 taps");
  end

  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Valid and tag
  dr_delay #(
      .T    (logic),
      .DEPTH(LATENCY),
      .RESET(1'b1)
  ) u_valid_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_valid),
      .out_data(out_valid)
  );

  dr_delay #(
      .T    (tag_t),
      .DEPTH(LATENCY)
  ) u_tag_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (in_tag),
      .out_data(out_tag)
  );

  // Products
  product_t product_i[DR_ALIGN_TAPS];
  product_t product_q[DR_ALIGN_TAPS];

  always_ff @(posedge clk) begin
    for (int k = 0; k < DR_ALIGN_TAPS; k++) begin
      product_i[k] <= $signed(taps[k]) * in_line[k].i;
      product_q[k] <= $signed(taps[k]) * in_line[k].q;
    end
  end

  // Two adder levels per group of four
  sum_t group_i[GROUPS];
  sum_t group_q[GROUPS];

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      group_i[g] <= (SUM_W'(product_i[4*g]) + SUM_W'(product_i[4*g+1]))
          + (SUM_W'(product_i[4*g+2]) + SUM_W'(product_i[4*g+3]));
      group_q[g] <= (SUM_W'(product_q[4*g]) + SUM_W'(product_q[4*g+1]))
          + (SUM_W'(product_q[4*g+2]) + SUM_W'(product_q[4*g+3]));
    end
  end

  // Groups and the rounding half
  sum_t total_i;
  sum_t total_q;

  always_ff @(posedge clk) begin
    total_i <= (group_i[0] + group_i[1]) + (group_i[2] + HALF);
    total_q <= (group_q[0] + group_q[1]) + (group_q[2] + HALF);
  end

  // Drop the fraction and saturate
  always_ff @(posedge clk) begin
    out_sample.i <= dr_saturate(64'(total_i >>> FRAC_W));
    out_sample.q <= dr_saturate(64'(total_q >>> FRAC_W));
  end

endmodule
