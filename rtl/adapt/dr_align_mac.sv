// Complex multiply-accumulate lanes for dr_align, each summing a * conj(b)
module dr_align_mac
  import dr_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned ACC_W = 45
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic                          in_first,
    input  logic                          in_last,
    input  dr_iq_t [LANES-1:0]            in_a,
    input  dr_iq_t [LANES-1:0]            in_b,
    output logic                          out_valid,
    output logic   [LANES-1:0][ACC_W-1:0] out_re,
    output logic   [LANES-1:0][ACC_W-1:0] out_im
);

  localparam int unsigned PROD_W = 2 * DR_SAMPLE_W;
  localparam int unsigned TERM_W = PROD_W + 1;

  typedef logic signed [PROD_W-1:0] product_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // Flags
  logic valid_q1;
  logic valid_q2;
  logic first_q1;
  logic first_q2;
  logic last_q1;
  logic last_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1  <= 1'b0;
      valid_q2  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_q1  <= in_valid;
      valid_q2  <= valid_q1;
      out_valid <= valid_q2 && last_q2;
    end
  end

  always_ff @(posedge clk) begin
    first_q1 <= in_first;
    first_q2 <= first_q1;
    last_q1  <= in_last;
    last_q2  <= last_q1;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    product_t ii_q1;
    product_t qq_q1;
    product_t qi_q1;
    product_t iq_q1;
    term_t    re_q2;
    term_t    im_q2;
    acc_t     acc_re;
    acc_t     acc_im;

    // Products
    always_ff @(posedge clk) begin
      ii_q1 <= in_a[lane].i * in_b[lane].i;
      qq_q1 <= in_a[lane].q * in_b[lane].q;
      qi_q1 <= in_a[lane].q * in_b[lane].i;
      iq_q1 <= in_a[lane].i * in_b[lane].q;
    end

    // Conjugate product terms
    always_ff @(posedge clk) begin
      re_q2 <= TERM_W'(ii_q1) + TERM_W'(qq_q1);
      im_q2 <= TERM_W'(qi_q1) - TERM_W'(iq_q1);
    end

    // Accumulate
    always_ff @(posedge clk) begin
      if (valid_q2) begin
        acc_re <= first_q2 ? ACC_W'(re_q2) : acc_re + ACC_W'(re_q2);
        acc_im <= first_q2 ? ACC_W'(im_q2) : acc_im + ACC_W'(im_q2);
      end
    end

    assign out_re[lane] = acc_re;
    assign out_im[lane] = acc_im;
  end

`ifndef SYNTHESIS
  // A sum is reported exactly three cycles after its last sample
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_last |-> ##3 out_valid);
`endif

endmodule
