// Normalized observation: the interpolated sample times the fixed-point gain,
// rounded by the gain's shift and saturated to 16 bits
module dr_align_scale
  import dr_pkg::*;
#(
    parameter type tag_t = logic,
    parameter int unsigned SHIFT_W = 6
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  dr_iq_t                 in_sample,
    input  tag_t                   in_tag,
    input  dr_real_t               gain_re,
    input  dr_real_t               gain_im,
    input  logic     [SHIFT_W-1:0] shift,
    output logic                   out_valid,
    output dr_iq_t                 out_sample,
    output tag_t                   out_tag
);

  localparam int unsigned LATENCY = 5;
  localparam int unsigned PROD_W = 2 * DR_SAMPLE_W + 1;
  localparam int unsigned ROUND_W = PROD_W + 1;

  typedef logic signed [ROUND_W-1:0] round_t;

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

  // Complex product
  logic signed [PROD_W-1:0] product_re;
  logic signed [PROD_W-1:0] product_im;

  dr_cmul3 #(
      .A_W(DR_SAMPLE_W),
      .B_W(DR_SAMPLE_W)
  ) u_product (
      .clk  (clk),
      .rst_n(rst_n),
      .a_re (gain_re),
      .a_im (gain_im),
      .b_re (in_sample.i),
      .b_im (in_sample.q),
      .p_re (product_re),
      .p_im (product_im)
  );

  // Round half up, then shift and saturate
  round_t rounded_re;
  round_t rounded_im;
  round_t half;

  assign half = round_t'(1) <<< (shift - 1'b1);

  always_ff @(posedge clk) begin
    rounded_re <= ROUND_W'(product_re) + half;
    rounded_im <= ROUND_W'(product_im) + half;
  end

  always_ff @(posedge clk) begin
    out_sample.i <= dr_saturate(64'(rounded_re >>> shift));
    out_sample.q <= dr_saturate(64'(rounded_im >>> shift));
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> shift != '0);
`endif

endmodule
