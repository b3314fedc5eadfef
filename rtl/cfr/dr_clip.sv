// Polar hard clipper.
// Every sample whose power exceeds C^2 is multiplied by a scale just below
// C/|x|, taken from a short reciprocal square root that never rounds up, so
// the result never leaves the circle of radius C. Each lane has its own
// reciprocal square root.
module dr_clip
  import dr_pkg::*;
  import dr_cfr_pkg::*;
#(
    // The clipper is the same for every build configuration
    /* verilator lint_off UNUSEDPARAM */
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned LATENCY = DR_CFR_CLIP_LATENCY
) (
    input  logic        clk,
    input  logic        rst_n,
    // Only the clip threshold is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dr_cfr_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dr_pair_t    in,
    output dr_pair_t    out
);

  localparam int unsigned PIPELINE = 6 + DR_CLIP_RSQRT_LATENCY;
  localparam int unsigned PAD = LATENCY - PIPELINE;
  localparam int unsigned FILL_W = 8;

  typedef struct packed {
    dr_real_t               i;
    dr_real_t               q;
    logic [DR_SAMPLE_W:0]   size_i;
    logic [DR_SAMPLE_W:0]   size_q;
    logic [DR_SAMPLE_W-1:0] threshold;
    logic                   clip;
  } lane_tag_t;

  // Epoch copy of the threshold
  logic                   epoch_q;
  logic [DR_SAMPLE_W-1:0] threshold_q;
  logic [DR_SAMPLE_W-1:0] threshold_now;

  assign threshold_now = in.side.epoch != epoch_q ? cfg.clip_threshold : threshold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q     <= 1'b0;
      threshold_q <= '0;
    end else begin
      epoch_q     <= in.side.epoch;
      threshold_q <= threshold_now;
    end
  end

  // Power
  dr_pair_t                                   pair_1;
  logic     [   DR_LANES-1:0][DR_POWER_W-1:0] square_i_1;
  logic     [   DR_LANES-1:0][DR_POWER_W-1:0] square_q_1;
  logic     [DR_SAMPLE_W-1:0]                 threshold_1;
  logic     [ DR_POWER_W-1:0]                 threshold_square_1;
  dr_pair_t                                   pair_2;
  logic     [   DR_LANES-1:0][DR_POWER_W-1:0] power_2;
  logic     [DR_SAMPLE_W-1:0]                 threshold_2;
  logic     [ DR_POWER_W-1:0]                 threshold_square_2;

  always_ff @(posedge clk) begin
    pair_1 <= in;
    for (int l = 0; l < DR_LANES; l++) begin
      square_i_1[l] <= DR_POWER_W'($signed(in.lane[l].i) * $signed(in.lane[l].i));
      square_q_1[l] <= DR_POWER_W'($signed(in.lane[l].q) * $signed(in.lane[l].q));
    end
    threshold_1        <= threshold_now;
    threshold_square_1 <= DR_POWER_W'(threshold_now * threshold_now);

    pair_2             <= pair_1;
    for (int l = 0; l < DR_LANES; l++) power_2[l] <= square_i_1[l] + square_q_1[l];
    threshold_2        <= threshold_1;
    threshold_square_2 <= threshold_square_1;
  end

  function automatic logic [16:0] magnitude(input dr_real_t value);
    return value < 0 ? 17'(-18'(value)) : 17'(value);
  endfunction

  // Reciprocal magnitude per lane, the sideband rides with lane 0
  lane_tag_t [DR_LANES-1:0]                           root_in_tag;
  lane_tag_t [DR_LANES-1:0]                           root_tag;
  logic      [DR_LANES-1:0][                     3:0] root_shift;
  logic      [DR_LANES-1:0][DR_CLIP_RECIPROCAL_W-1:0] root_reciprocal;
  dr_side_t                                           side_root;

  always_comb begin
    for (int l = 0; l < DR_LANES; l++) begin
      root_in_tag[l].i         = pair_2.lane[l].i;
      root_in_tag[l].q         = pair_2.lane[l].q;
      root_in_tag[l].size_i    = magnitude(pair_2.lane[l].i);
      root_in_tag[l].size_q    = magnitude(pair_2.lane[l].q);
      root_in_tag[l].threshold = threshold_2;
      root_in_tag[l].clip      = threshold_2 != '0 && power_2[l] > threshold_square_2;
    end
  end

  for (genvar l = 0; l < DR_LANES; l++) begin : g_lane
    dr_clip_rsqrt #(
        .tag_t(lane_tag_t)
    ) u_rsqrt (
        .clk           (clk),
        .rst_n         (rst_n),
        .in_power      (power_2[l]),
        .in_tag        (root_in_tag[l]),
        .out_reciprocal(root_reciprocal[l]),
        .out_shift     (root_shift[l]),
        .out_tag       (root_tag[l])
    );
  end

  dr_side_t [DR_CLIP_RSQRT_LATENCY-1:0] side_q;

  always_ff @(posedge clk) side_q <= {side_q[DR_CLIP_RSQRT_LATENCY-2:0], pair_2.side};

  assign side_root = side_q[DR_CLIP_RSQRT_LATENCY-1];

  // Scale q = C/|x| in units of 2^-16, truncated
  lane_tag_t [DR_LANES-1:0]       scale_tag_3;
  logic      [DR_LANES-1:0][31:0] scale_product_3;
  logic      [DR_LANES-1:0][ 3:0] scale_shift_3;
  lane_tag_t [DR_LANES-1:0]       scale_tag_4;
  logic      [DR_LANES-1:0][15:0] scale_4;
  lane_tag_t [DR_LANES-1:0]       scale_tag_5;
  logic      [DR_LANES-1:0][31:0] magnitude_i_5;
  logic      [DR_LANES-1:0][31:0] magnitude_q_5;
  dr_side_t                       side_3;
  dr_side_t                       side_4;
  dr_side_t                       side_5;


  function automatic dr_real_t signed_result(input dr_real_t value, input logic [15:0] size);
    return value < 0 ? -dr_real_t'(size) : dr_real_t'(size);
  endfunction

  always_ff @(posedge clk) begin
    side_3 <= side_root;
    side_4 <= side_3;
    side_5 <= side_4;
    for (int l = 0; l < DR_LANES; l++) begin
      scale_tag_3[l]     <= root_tag[l];
      scale_product_3[l] <= root_tag[l].threshold * root_reciprocal[l];
      scale_shift_3[l]   <= root_shift[l];

      scale_tag_4[l]     <= scale_tag_3[l];
      scale_4[l]         <= 16'(({15'd0, scale_product_3[l]} << scale_shift_3[l]) >> 14);

      scale_tag_5[l]     <= scale_tag_4[l];
      magnitude_i_5[l]   <= 32'(scale_tag_4[l].size_i * scale_4[l]);
      magnitude_q_5[l]   <= 32'(scale_tag_4[l].size_q * scale_4[l]);
    end
  end

  dr_pair_t result;

  always_comb begin
    result.side = side_5;
    for (int l = 0; l < DR_LANES; l++) begin
      if (scale_tag_5[l].clip) begin
        result.lane[l].i = signed_result(scale_tag_5[l].i, magnitude_i_5[l][31:16]);
        result.lane[l].q = signed_result(scale_tag_5[l].q, magnitude_q_5[l][31:16]);
      end else begin
        result.lane[l].i = scale_tag_5[l].i;
        result.lane[l].q = scale_tag_5[l].q;
      end
    end
  end

  // Output, zero until the pipeline holds pairs from after reset
  logic     [FILL_W-1:0] fill_q;
  logic                  filled;
  logic                  settled;
  dr_pair_t              clipped_q;
  dr_pair_t              padded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_q <= '0;
    else if (!settled) fill_q <= fill_q + 1'b1;
  end

  assign filled  = fill_q >= FILL_W'(PIPELINE - 1);
  assign settled = fill_q == FILL_W'(LATENCY - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) clipped_q <= '0;
    else clipped_q <= filled ? result : '0;
  end

  // The pad holds no reset, so its output is gated until it has filled
  dr_delay #(
      .T    (dr_pair_t),
      .DEPTH(PAD)
  ) u_pad (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (clipped_q),
      .out_data(padded)
  );

  assign out = settled ? padded : '0;

  // Output power and its limit, for the bound checks only
  logic [DR_LANES-1:0][DR_POWER_W-1:0] result_power;
  logic [DR_LANES-1:0][DR_POWER_W-1:0] result_limit;

  always_comb begin
    for (int l = 0; l < DR_LANES; l++) begin
      result_power[l] = DR_POWER_W'($signed(result.lane[l].i) * $signed(result.lane[l].i)) +
          DR_POWER_W'($signed(result.lane[l].q) * $signed(result.lane[l].q));
      result_limit[l] = DR_POWER_W'(scale_tag_5[l].threshold * scale_tag_5[l].threshold);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (LATENCY >= PIPELINE)
    else $fatal(1, "dr_clip: latency %0d below the pipeline %0d", LATENCY, PIPELINE);
  end

  // The output never leaves the circle of radius C
  for (genvar l = 0; l < DR_LANES; l++) begin : g_bound
    // Both truncations round down
    a_scale_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
                     filled |-> (48'(scale_4[l]) << 14) <= (48'($past(
        scale_product_3[l]
    )) << $past(
        scale_shift_3[l]
    )))
    else $error("dr_clip: lane %0d scale rounded up", l);

    a_product_floor :
    assert property (@(posedge clk) disable iff (!rst_n)
                     filled |-> (48'(magnitude_i_5[l][31:16]) << 16) <= 48'(scale_tag_5[l].size_i) * 48'($past(
        scale_4[l]
    )) && (48'(magnitude_q_5[l][31:16]) << 16) <= 48'(scale_tag_5[l].size_q) * 48'($past(
        scale_4[l]
    )))
    else $error("dr_clip: lane %0d product rounded up", l);

    a_clip_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (filled && scale_tag_5[l].threshold != '0) |-> result_power[l] <= result_limit[l])
    else $error("dr_clip: lane %0d above the clip threshold", l);
  end
`endif

`ifdef FORMAL
  `include "dr_formal_reset.svh"

  // Scale and product inputs, one cycle back
  logic [DR_LANES-1:0][31:0] formal_product_4;
  logic [DR_LANES-1:0][ 3:0] formal_shift_4;
  logic [DR_LANES-1:0][15:0] formal_scale_5;

  always_ff @(posedge clk) begin
    formal_product_4 <= scale_product_3;
    formal_shift_4   <= scale_shift_3;
    formal_scale_5   <= scale_4;
  end

  for (genvar l = 0; l < DR_LANES; l++) begin : g_formal_bound
    // Both truncations round down
    f_scale_floor :
    assert property (@(posedge clk)
      !rst_n || !filled ||
      (48'(scale_4[l]) << 14) <= (48'(formal_product_4[l]) << formal_shift_4[l]));

    f_product_floor :
    assert property (@(posedge clk)
      !rst_n || !filled ||
      ((48'(magnitude_i_5[l][31:16]) << 16) <= 48'(scale_tag_5[l].size_i) * 48'(formal_scale_5[l]) &&
       (48'(magnitude_q_5[l][31:16]) << 16) <= 48'(scale_tag_5[l].size_q) * 48'(formal_scale_5[l])));

    f_clip_bound :
    assert property (@(posedge clk)
      !rst_n || !filled || scale_tag_5[l].threshold == '0 || result_power[l] <= result_limit[l]);
  end
`endif

endmodule
