// Complex multiply-accumulate in the solver float format.
// The unit computes c + a * b, or c - a * b, with either operand optionally
// conjugated. It is a free-running pipeline of four real multipliers and two
// rows of two adders, so it takes one operation per cycle and never stalls.
module dr_fp_cmac
  import dr_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    input  dr_cfloat_t a,
    input  dr_cfloat_t b,
    input  dr_cfloat_t c,
    input  logic       conj_a,
    input  logic       conj_b,
    input  logic       negate,
    input  tag_t       in_tag,
    output logic       out_valid,
    output dr_cfloat_t result,
    output logic       overflow,
    output tag_t       out_tag
);

  localparam int unsigned MUL_LATENCY = 4;
  localparam int unsigned ADD_LATENCY = 4;
  localparam int unsigned LATENCY = MUL_LATENCY + 2 * ADD_LATENCY;

  typedef struct packed {
    dr_cfloat_t addend;
    logic       negate;
  } addend_t;

  // Conjugates
  dr_cfloat_t a_in;
  dr_cfloat_t b_in;

  always_comb begin
    a_in = a;
    b_in = b;
    a_in.im.sign = a.im.sign ^ conj_a;
    b_in.im.sign = b.im.sign ^ conj_b;
  end

  // Real products
  dr_float_t product_rr;
  dr_float_t product_ii;
  dr_float_t product_ri;
  dr_float_t product_ir;
  logic [3:0] product_valid;
  logic [3:0] product_overflow;

  dr_fp_mul u_mul_rr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a_in.re),
      .b        (b_in.re),
      .out_valid(product_valid[0]),
      .result   (product_rr),
      .overflow (product_overflow[0])
  );

  dr_fp_mul u_mul_ii (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a_in.im),
      .b        (b_in.im),
      .out_valid(product_valid[1]),
      .result   (product_ii),
      .overflow (product_overflow[1])
  );

  dr_fp_mul u_mul_ri (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a_in.re),
      .b        (b_in.im),
      .out_valid(product_valid[2]),
      .result   (product_ri),
      .overflow (product_overflow[2])
  );

  dr_fp_mul u_mul_ir (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .a        (a_in.im),
      .b        (b_in.re),
      .out_valid(product_valid[3]),
      .result   (product_ir),
      .overflow (product_overflow[3])
  );

  // Complex product
  dr_float_t product_ii_negated;
  dr_cfloat_t product;
  logic [1:0] product_sum_valid;
  logic [1:0] product_sum_overflow;

  always_comb begin
    product_ii_negated = product_ii;
    product_ii_negated.sign = ~product_ii.sign;
  end

  dr_fp_add u_add_product_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (product_valid[0]),
      .a        (product_rr),
      .b        (product_ii_negated),
      .out_valid(product_sum_valid[0]),
      .result   (product.re),
      .overflow (product_sum_overflow[0])
  );

  dr_fp_add u_add_product_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (product_valid[2]),
      .a        (product_ri),
      .b        (product_ir),
      .out_valid(product_sum_valid[1]),
      .result   (product.im),
      .overflow (product_sum_overflow[1])
  );

  // Addend, tag and flags delayed to meet the product
  addend_t addend_pipe[MUL_LATENCY+ADD_LATENCY];
  tag_t tag_pipe[LATENCY];
  logic product_overflow_pipe[ADD_LATENCY];
  logic sum_overflow_pipe[ADD_LATENCY];

  always_ff @(posedge clk) begin
    addend_pipe[0] <= '{addend: c, negate: negate};
    for (int stage = 1; stage < MUL_LATENCY + ADD_LATENCY; stage++) begin
      addend_pipe[stage] <= addend_pipe[stage-1];
    end

    tag_pipe[0] <= in_tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_pipe[stage] <= tag_pipe[stage-1];
    end

    product_overflow_pipe[0] <= |product_overflow;
    sum_overflow_pipe[0] <= product_overflow_pipe[ADD_LATENCY-1] | (|product_sum_overflow);
    for (int stage = 1; stage < ADD_LATENCY; stage++) begin
      product_overflow_pipe[stage] <= product_overflow_pipe[stage-1];
      sum_overflow_pipe[stage] <= sum_overflow_pipe[stage-1];
    end
  end

  // Accumulate
  addend_t addend_now;
  dr_cfloat_t product_signed;
  logic [1:0] result_valid;
  logic [1:0] result_overflow;

  always_comb begin
    addend_now = addend_pipe[MUL_LATENCY+ADD_LATENCY-1];
    product_signed = product;
    product_signed.re.sign = product.re.sign ^ addend_now.negate;
    product_signed.im.sign = product.im.sign ^ addend_now.negate;
  end

  dr_fp_add u_add_result_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (product_sum_valid[0]),
      .a        (addend_now.addend.re),
      .b        (product_signed.re),
      .out_valid(result_valid[0]),
      .result   (result.re),
      .overflow (result_overflow[0])
  );

  dr_fp_add u_add_result_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (product_sum_valid[1]),
      .a        (addend_now.addend.im),
      .b        (product_signed.im),
      .out_valid(result_valid[1]),
      .result   (result.im),
      .overflow (result_overflow[1])
  );

  assign out_valid = result_valid[0];
  assign overflow  = sum_overflow_pipe[ADD_LATENCY-1] | (|result_overflow);
  assign out_tag   = tag_pipe[LATENCY-1];

`ifndef SYNTHESIS
  // The four lanes run in lock step
  assert property (@(posedge clk) disable iff (!rst_n) product_valid == {4{product_valid[0]}});
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == {2{result_valid[0]}});
`endif

endmodule
