// Float datapath of dr_solve. Each issued operation reads its operands from
// the matrix RAM, the accumulator RAM or a held scalar, goes through the
// complex MAC and is written back by its tag. Intake beats share the RAM write
// ports with the MAC, and the solution is scaled by the block exponents on its
// way out.
module dr_solve_datapath
  import dr_pkg::*;
  import dr_solve_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic                           run_start,
    input logic        [   DR_SIZE_W-1:0] run_size,
    input logic signed [DR_BFP_EXP_W-1:0] run_matrix_exp,
    input logic signed [DR_BFP_EXP_W-1:0] run_vector_exp,
    input dr_float_t                      run_rho,
    input dr_float_t                      run_pivot_floor,

    input logic                        load_valid,
    input logic                        load_vector,
    input logic       [DR_COEFF_W-1:0] load_row,
    input logic       [DR_COEFF_W-1:0] load_col,
    input dr_cfloat_t                  load_value,

    input  logic         issue_valid,
    input  dr_solve_op_t issue_op,
    output logic         mac_out_valid,
    output logic         mac_overflow,

    input  logic                     direct_read,
    input  dr_solve_acc_addr_t       direct_read_addr,
    output dr_float_t                pivot_value,
    output dr_float_t                floor_absolute,
    input  logic                     rsqrt_out_valid,
    input  dr_float_t                inverse_next,
    output dr_cfloat_t               output_value,
    output logic               [1:0] output_saturated
);

  localparam int unsigned SIZE_MAX = CFG.coeffs;
  localparam int unsigned INDEX_W = $clog2(SIZE_MAX);
  localparam int unsigned MAT_ADDR_W = 2 * INDEX_W;
  localparam int unsigned ACC_ADDR_W = INDEX_W + 1;
  localparam int unsigned MAT_DEPTH = SIZE_MAX * SIZE_MAX;
  localparam int unsigned ACC_DEPTH = 2 * SIZE_MAX;
  localparam int unsigned WORD_W = $bits(dr_cfloat_t);
  localparam int unsigned SIG_W = DR_FLOAT_FRAC_W + 1;
  localparam int unsigned EXP_W = DR_FLOAT_EXP_W + 2;
  localparam logic [DR_FLOAT_EXP_W-1:0] EXP_MAX = '1;

  localparam dr_float_t FLOAT_ZERO = '0;
  localparam dr_float_t FLOAT_ONE = '{
      sign: 1'b0,
      exponent: DR_FLOAT_EXP_W'(DR_FLOAT_BIAS),
      fraction: '0
  };
  localparam dr_cfloat_t CFLOAT_ZERO = '0;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [MAT_ADDR_W-1:0] mat_addr_t;
  typedef logic [ACC_ADDR_W-1:0] acc_addr_t;

  typedef struct packed {
    dr_solve_dest_e     dest;
    dr_solve_keep_e     keep;
    dr_solve_mat_addr_t mat_addr;
    dr_solve_acc_addr_t acc_addr;
  } tag_t;

  // Floats of 1/K, rounded to nearest, built at elaboration
  typedef dr_float_t [SIZE_MAX:0] reciprocal_table_t;

  function automatic reciprocal_table_t build_reciprocals();
    int unsigned log2_size;
    build_reciprocals = '0;
    for (int unsigned size = 1; size <= SIZE_MAX; size++) begin
      log2_size = $clog2(size + 1) - 1;
      build_reciprocals[size] = FLOAT_ONE;
      if (size == (1 << log2_size)) begin
        build_reciprocals[size].exponent = DR_FLOAT_EXP_W'(DR_FLOAT_BIAS - log2_size);
      end else begin
        build_reciprocals[size].exponent = DR_FLOAT_EXP_W'(DR_FLOAT_BIAS - log2_size - 1);
        build_reciprocals[size].fraction =
            DR_FLOAT_FRAC_W'(((64'd1 << (SIG_W + 1 + log2_size)) / 64'(size) + 64'd1) >> 1);
      end
    end
  endfunction

  localparam reciprocal_table_t RECIPROCALS = build_reciprocals();

  function automatic mat_addr_t mat_address(index_t row, index_t col);
    return {row, col};
  endfunction

  function automatic acc_addr_t vector_address(index_t row);
    return {1'b1, row};
  endfunction

  // Scalars of the run
  logic signed [DR_BFP_EXP_W:0] output_shift;
  dr_float_t rho;
  dr_float_t floor_relative;
  dr_float_t reciprocal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_shift <= '0;
      rho <= FLOAT_ZERO;
      floor_relative <= FLOAT_ZERO;
      reciprocal <= FLOAT_ONE;
    end else if (run_start) begin
      output_shift <= (DR_BFP_EXP_W + 1)'(run_vector_exp) - (DR_BFP_EXP_W + 1)'(run_matrix_exp);
      rho <= run_rho;
      floor_relative <= run_pivot_floor;
      reciprocal <= (run_size <= DR_SIZE_W'(SIZE_MAX)) ? RECIPROCALS[run_size] : FLOAT_ONE;
    end
  end

  // Storage read data
  dr_cfloat_t mat_rd_data;
  dr_cfloat_t acc_rd_data;

  assign pivot_value = acc_rd_data.re;

  // Held operands and kept results
  dr_cfloat_t held_b;
  dr_cfloat_t kept_result;
  dr_float_t lambda;
  dr_float_t inverse;

  // Operand stages
  logic op_valid_q0;
  dr_solve_op_t op_q0;
  logic op_valid_q1;
  dr_solve_op_t op_q1;
  logic op_valid_q2;
  logic conj_a_q2;
  logic conj_b_q2;
  logic negate_q2;
  tag_t tag_q2;
  dr_cfloat_t a_q2;
  dr_cfloat_t b_q2;
  dr_cfloat_t c_q2;
  dr_cfloat_t a_next;
  dr_cfloat_t b_next;
  dr_cfloat_t c_next;

  always_comb begin
    unique case (op_q1.a_source)
      A_MAT: a_next = mat_rd_data;
      A_ACC: a_next = acc_rd_data;
      A_RHO: a_next = '{re: rho, im: FLOAT_ZERO};
      A_FLOOR: a_next = '{re: floor_relative, im: FLOAT_ZERO};
      A_LAMBDA: a_next = '{re: lambda, im: FLOAT_ZERO};
      A_INV: a_next = '{re: inverse, im: FLOAT_ZERO};
      default: a_next = CFLOAT_ZERO;
    endcase

    unique case (op_q1.b_source)
      B_MAT: b_next = mat_rd_data;
      B_HELD: b_next = held_b;
      B_RESULT: b_next = kept_result;
      B_RECIPROCAL: b_next = '{re: reciprocal, im: FLOAT_ZERO};
      B_INV: b_next = '{re: inverse, im: FLOAT_ZERO};
      default: b_next = '{re: FLOAT_ONE, im: FLOAT_ZERO};
    endcase

    unique case (op_q1.c_source)
      C_MAT:   c_next = mat_rd_data;
      C_ACC:   c_next = acc_rd_data;
      default: c_next = CFLOAT_ZERO;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q0 <= 1'b0;
      op_valid_q1 <= 1'b0;
      op_valid_q2 <= 1'b0;
    end else begin
      op_valid_q0 <= issue_valid;
      op_valid_q1 <= op_valid_q0;
      op_valid_q2 <= op_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    op_q0 <= issue_op;
    op_q1 <= op_q0;
    conj_a_q2 <= op_q1.conj_a;
    conj_b_q2 <= op_q1.conj_b;
    negate_q2 <= op_q1.negate;
    tag_q2 <= '{
        dest: op_q1.dest,
        keep: op_q1.keep,
        mat_addr: op_q1.mat_addr,
        acc_addr: op_q1.acc_addr
    };
    a_q2 <= a_next;
    b_q2 <= b_next;
    c_q2 <= c_next;
  end

  // MAC
  dr_cfloat_t mac_result;
  tag_t mac_out_tag;

  dr_fp_cmac #(
      .tag_t(tag_t)
  ) u_cmac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_valid_q2),
      .a        (a_q2),
      .b        (b_q2),
      .c        (c_q2),
      .conj_a   (conj_a_q2),
      .conj_b   (conj_b_q2),
      .negate   (negate_q2),
      .in_tag   (tag_q2),
      .out_valid(mac_out_valid),
      .result   (mac_result),
      .overflow (mac_overflow),
      .out_tag  (mac_out_tag)
  );

  // Storage
  logic mat_wr_en;
  mat_addr_t mat_wr_addr;
  dr_cfloat_t mat_wr_data;
  logic mat_rd_en;
  mat_addr_t mat_rd_addr;
  logic acc_wr_en;
  acc_addr_t acc_wr_addr;
  dr_cfloat_t acc_wr_data;
  logic acc_rd_en;
  acc_addr_t acc_rd_addr;

  always_comb begin
    if (load_valid) begin
      mat_wr_en   = !load_vector;
      mat_wr_addr = mat_address(index_t'(load_row), index_t'(load_col));
      mat_wr_data = load_value;
      acc_wr_en   = load_vector;
      acc_wr_addr = vector_address(index_t'(load_row));
      acc_wr_data = load_value;
    end else begin
      mat_wr_en   = mac_out_valid && (mac_out_tag.dest == DEST_MAT);
      mat_wr_addr = mat_addr_t'(mac_out_tag.mat_addr);
      mat_wr_data = mac_result;
      acc_wr_en   = mac_out_valid && (mac_out_tag.dest == DEST_ACC);
      acc_wr_addr = acc_addr_t'(mac_out_tag.acc_addr);
      acc_wr_data = mac_result;
    end

    mat_rd_en   = op_valid_q0;
    mat_rd_addr = mat_addr_t'(op_q0.mat_addr);
    acc_rd_en   = op_valid_q0 || direct_read;
    acc_rd_addr = acc_addr_t'(direct_read ? direct_read_addr : op_q0.acc_addr);
  end

  dr_ram_1r1w #(
      .DEPTH(MAT_DEPTH),
      .WIDTH(WORD_W)
  ) u_matrix_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (mat_wr_en),
      .wr_addr(mat_wr_addr),
      .wr_data(mat_wr_data),
      .rd_en  (mat_rd_en),
      .rd_addr(mat_rd_addr),
      .rd_data(mat_rd_data)
  );

  // The accumulators take a register-file macro although they fit in flops.
  // In flops the registered read select fans out to every word and misses
  // the clock by several periods.
  dr_ram_1r1w #(
      .DEPTH       (ACC_DEPTH),
      .WIDTH       (WORD_W),
      .PREFER_MACRO(1'b1)
  ) u_accumulator_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (acc_wr_en),
      .wr_addr(acc_wr_addr),
      .wr_data(acc_wr_data),
      .rd_en  (acc_rd_en),
      .rd_addr(acc_rd_addr),
      .rd_data(acc_rd_data)
  );

  // Kept results and held operand
  always_ff @(posedge clk) begin
    if (op_valid_q1 && op_q1.hold_b) begin
      held_b <= mat_rd_data;
    end else if (mac_out_valid && mac_out_tag.keep == KEEP_HELD) begin
      held_b <= mac_result;
    end
    if (mac_out_valid && mac_out_tag.keep == KEEP_RESULT) kept_result <= mac_result;
    if (mac_out_valid && mac_out_tag.keep == KEEP_LAMBDA) lambda <= mac_result.re;
    if (mac_out_valid && mac_out_tag.keep == KEEP_FLOOR) floor_absolute <= mac_result.re;
    if (rsqrt_out_valid) inverse <= inverse_next;
  end

  // Output scaling by 2^(vector_exp - matrix_exp)
  function automatic dr_float_t rescale(dr_float_t value, logic signed [DR_BFP_EXP_W:0] shift,
                                        output logic saturated);
    logic signed [EXP_W-1:0] exponent;
    rescale   = value;
    saturated = 1'b0;
    exponent  = EXP_W'(value.exponent) + EXP_W'(shift);
    if (value.exponent == '0 || exponent < EXP_W'(1)) begin
      rescale = FLOAT_ZERO;
    end else if (exponent > EXP_W'(EXP_MAX)) begin
      rescale.exponent = EXP_MAX;
      rescale.fraction = '1;
      saturated = 1'b1;
    end else begin
      rescale.exponent = exponent[DR_FLOAT_EXP_W-1:0];
    end
  endfunction

  always_comb begin
    output_value.re = rescale(acc_rd_data.re, output_shift, output_saturated[0]);
    output_value.im = rescale(acc_rd_data.im, output_shift, output_saturated[1]);
  end

`ifndef SYNTHESIS
  // Loads never meet MAC write-back
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> !mac_out_valid);

  // Reads outside the pipeline never meet an issued operation
  assert property (@(posedge clk) disable iff (!rst_n) direct_read |-> !op_valid_q0);
`endif

endmodule
