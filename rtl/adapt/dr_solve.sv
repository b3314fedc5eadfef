// Regularized complex least-squares solver for the adaptation engine.
// Entries arrive in block floating point and are stored as floats, then a run
// adds rho * trace / K to the diagonal, factors in place by Cholesky and does
// forward and back substitution. Every step is c +/- a * b on one pipelined
// complex MAC, with independent dot products interleaved to hide its latency.
// The diagonal keeps 1 / L_jj from dr_rsqrt, so nothing divides.
module dr_solve
  import dr_pkg::*;
#(
    parameter dr_cfg_t CFG = DR_CFG_DEFAULT,
    parameter type req_t = dr_solve_req_t,
    parameter type rsp_t = dr_solve_rsp_t
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             req_valid,
    output logic             req_ready,
    input  req_t             req,
    output logic             rsp_valid,
    input  logic             rsp_ready,
    output rsp_t             rsp,
    output logic      [31:0] solve_cycles,
    input  logic             root_valid,
    input  dr_float_t        root_value,
    output logic             root_done,
    output dr_float_t        root_inverse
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

  // Issue to write-back is the issue register, the RAM read, the operand
  // register and the MAC. A round that touches the same accumulator again must
  // be at least this long.
  localparam int unsigned MAC_LATENCY = 12;
  localparam int unsigned ROUND_MIN = MAC_LATENCY + 4;
  localparam int unsigned SLOT_W = $clog2(SIZE_MAX + ROUND_MIN);
  localparam int unsigned INFLIGHT_W = $clog2(ROUND_MIN + 2);

  localparam dr_float_t FLOAT_ZERO = '0;
  localparam dr_float_t FLOAT_ONE = '{
      sign: 1'b0,
      exponent: DR_FLOAT_EXP_W'(DR_FLOAT_BIAS),
      fraction: '0
  };
  localparam dr_cfloat_t CFLOAT_ZERO = '0;

  if (SIZE_MAX > DR_COEFF_MAX || (1 << INDEX_W) != SIZE_MAX) begin : g_size_check
    $error("dr_solve needs a power-of-two coefficient count up to DR_COEFF_MAX");
  end

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [MAT_ADDR_W-1:0] mat_addr_t;
  typedef logic [ACC_ADDR_W-1:0] acc_addr_t;

  typedef enum logic [2:0] {
    A_ZERO,
    A_MAT,
    A_ACC,
    A_RHO,
    A_FLOOR,
    A_LAMBDA,
    A_INV
  } a_source_e;

  typedef enum logic [2:0] {
    B_ONE,
    B_MAT,
    B_HELD,
    B_RESULT,
    B_RECIPROCAL,
    B_INV
  } b_source_e;

  typedef enum logic [1:0] {
    C_ZERO,
    C_MAT,
    C_ACC
  } c_source_e;

  typedef enum logic [1:0] {
    DEST_NONE,
    DEST_ACC,
    DEST_MAT
  } dest_e;

  typedef enum logic [2:0] {
    KEEP_NONE,
    KEEP_RESULT,
    KEEP_LAMBDA,
    KEEP_FLOOR,
    KEEP_HELD
  } keep_e;

  typedef struct packed {
    a_source_e a_source;
    b_source_e b_source;
    c_source_e c_source;
    logic      conj_a;
    logic      conj_b;
    logic      negate;
    logic      hold_b;
    dest_e     dest;
    keep_e     keep;
    mat_addr_t mat_addr;
    acc_addr_t acc_addr;
  } op_t;

  typedef struct packed {
    dest_e     dest;
    keep_e     keep;
    mat_addr_t mat_addr;
    acc_addr_t acc_addr;
  } tag_t;

  typedef enum logic [4:0] {
    S_IDLE,
    S_START,
    S_TRACE,
    S_MEAN,
    S_SCALARS,
    S_COL_LOAD,
    S_COL_ROUND,
    S_PIVOT_READ,
    S_PIVOT_CHECK,
    S_RSQRT_WAIT,
    S_COL_SCALE,
    S_FWD_SCALE,
    S_FWD_ROUND,
    S_BACK_SCALE,
    S_BACK_ROUND,
    S_OUT_READ,
    S_OUT_LOAD,
    S_OUT_HOLD,
    S_FAIL_HOLD,
    S_DRAIN
  } state_e;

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

  // State
  state_e state;
  state_e after_drain;
  logic [DR_SIZE_W-1:0] size;
  index_t last_index;
  index_t column;
  index_t step;
  logic [SLOT_W-1:0] slot;
  logic signed [DR_BFP_EXP_W:0] output_shift;
  dr_float_t rho;
  dr_float_t floor_relative;
  dr_float_t reciprocal;
  logic overflow_seen;
  logic pivot_failed;
  logic [31:0] cycle_count;
  logic [INFLIGHT_W-1:0] inflight;

  // Storage read data
  dr_cfloat_t mat_rd_data;
  dr_cfloat_t acc_rd_data;

  // Held operands and kept results
  dr_cfloat_t held_b;
  dr_cfloat_t kept_result;
  dr_float_t lambda;
  dr_float_t floor_absolute;
  dr_float_t inverse;

  // Request intake
  logic request_fire;
  logic load_fire;

  // Requests wait one cycle after reset so none is taken in the release cycle
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  assign req_ready = out_of_reset && (state == S_IDLE);
  assign request_fire = req_valid && req_ready;
  assign load_fire = request_fire && (req.op != DR_SOLVE_RUN);

  // Block float to float, upper entries dropped
  logic load_take;
  logic load_valid;
  logic load_vector;
  logic [DR_COEFF_W-1:0] load_row;
  logic [DR_COEFF_W-1:0] load_col;
  dr_cfloat_t load_value;
  logic load_busy;

  assign load_take = load_fire && (req.op == DR_SOLVE_VECTOR || req.row >= req.col);

  dr_solve_intake u_intake (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (load_take),
      .in_op     (req.op),
      .in_row    (req.row),
      .in_col    (req.col),
      .in_value  (req.value),
      .out_valid (load_valid),
      .out_vector(load_vector),
      .out_row   (load_row),
      .out_col   (load_col),
      .out_value (load_value),
      .busy      (load_busy)
  );

  // Round bookkeeping
  index_t round_length;
  logic [SLOT_W-1:0] round_period;
  logic round_issue;
  logic round_done;
  index_t row;

  always_comb begin
    round_length = '0;
    unique case (state)
      S_COL_LOAD, S_COL_ROUND, S_COL_SCALE: round_length = last_index - column;
      S_FWD_ROUND: round_length = last_index - step - index_t'(1);
      S_BACK_ROUND: round_length = step - index_t'(1);
      default: round_length = '0;
    endcase
    round_issue = (slot <= SLOT_W'(round_length));
    if (state == S_COL_SCALE || SLOT_W'(round_length) >= SLOT_W'(ROUND_MIN - 1)) begin
      round_period = SLOT_W'(round_length);
    end else begin
      round_period = SLOT_W'(ROUND_MIN - 1);
    end
    round_done = (slot == round_period);
  end

  // Operation issue
  logic issue_valid;
  op_t  issue_op;

  always_comb begin
    issue_valid = 1'b0;
    issue_op = '{
        a_source: A_ZERO,
        b_source: B_ONE,
        c_source: C_ZERO,
        conj_a: 1'b0,
        conj_b: 1'b0,
        negate: 1'b0,
        hold_b: 1'b0,
        dest: DEST_NONE,
        keep: KEEP_NONE,
        mat_addr: '0,
        acc_addr: '0
    };
    row = '0;

    unique case (state)
      S_TRACE: begin
        issue_valid = 1'b1;
        issue_op.a_source = A_MAT;
        issue_op.c_source = (column == '0) ? C_ZERO : C_ACC;
        issue_op.mat_addr = mat_address(column, column);
        issue_op.dest = DEST_ACC;
      end

      S_MEAN: begin
        issue_valid = 1'b1;
        issue_op.a_source = A_ACC;
        issue_op.b_source = B_RECIPROCAL;
        issue_op.keep = KEEP_RESULT;
      end

      S_SCALARS: begin
        issue_valid = 1'b1;
        issue_op.a_source = (slot == '0) ? A_RHO : A_FLOOR;
        issue_op.b_source = B_RESULT;
        issue_op.keep = (slot == '0) ? KEEP_LAMBDA : KEEP_FLOOR;
      end

      S_COL_LOAD: begin
        row = column + index_t'(slot);
        issue_valid = round_issue;
        issue_op.a_source = (slot == '0) ? A_LAMBDA : A_ZERO;
        issue_op.c_source = C_MAT;
        issue_op.mat_addr = mat_address(row, column);
        issue_op.acc_addr = {1'b0, row};
        issue_op.dest = DEST_ACC;
      end

      S_COL_ROUND: begin
        row = column + index_t'(slot);
        issue_valid = round_issue;
        issue_op.a_source = A_MAT;
        issue_op.b_source = (slot == '0) ? B_MAT : B_HELD;
        issue_op.hold_b = (slot == '0);
        issue_op.conj_b = 1'b1;
        issue_op.negate = 1'b1;
        issue_op.c_source = C_ACC;
        issue_op.mat_addr = mat_address(row, step);
        issue_op.acc_addr = {1'b0, row};
        issue_op.dest = DEST_ACC;
      end

      S_COL_SCALE: begin
        row = column + index_t'(slot);
        issue_valid = round_issue;
        issue_op.a_source = (slot == '0) ? A_INV : A_ACC;
        issue_op.b_source = (slot == '0) ? B_ONE : B_INV;
        issue_op.mat_addr = mat_address(row, column);
        issue_op.acc_addr = {1'b0, row};
        issue_op.dest = DEST_MAT;
      end

      S_FWD_SCALE, S_BACK_SCALE: begin
        issue_valid = 1'b1;
        issue_op.a_source = A_ACC;
        issue_op.b_source = B_MAT;
        issue_op.mat_addr = mat_address(step, step);
        issue_op.acc_addr = vector_address(step);
        issue_op.dest = DEST_ACC;
        issue_op.keep = KEEP_HELD;
      end

      S_FWD_ROUND: begin
        row = step + index_t'(1) + index_t'(slot);
        issue_valid = round_issue;
        issue_op.a_source = A_MAT;
        issue_op.b_source = B_HELD;
        issue_op.negate = 1'b1;
        issue_op.c_source = C_ACC;
        issue_op.mat_addr = mat_address(row, step);
        issue_op.acc_addr = vector_address(row);
        issue_op.dest = DEST_ACC;
      end

      S_BACK_ROUND: begin
        row = step - index_t'(1) - index_t'(slot);
        issue_valid = round_issue;
        issue_op.a_source = A_MAT;
        issue_op.conj_a = 1'b1;
        issue_op.b_source = B_HELD;
        issue_op.negate = 1'b1;
        issue_op.c_source = C_ACC;
        issue_op.mat_addr = mat_address(step, row);
        issue_op.acc_addr = vector_address(row);
        issue_op.dest = DEST_ACC;
      end

      default: issue_valid = 1'b0;
    endcase
  end

  // Pivot test and reciprocal square root. While the solver is idle the
  // loop borrows the root for its NMSE and gain ratios, one at a time.
  logic pivot_check;
  logic pivot_fail;
  logic pivot_out_valid;
  logic rsqrt_out_valid;
  logic root_pending;
  dr_float_t inverse_next;

  assign pivot_check = (state == S_PIVOT_CHECK);
  assign rsqrt_out_valid = pivot_out_valid && !root_pending;
  assign root_done = pivot_out_valid && root_pending;
  assign root_inverse = inverse_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) root_pending <= 1'b0;
    else if (root_valid) root_pending <= 1'b1;
    else if (pivot_out_valid) root_pending <= 1'b0;
  end

  dr_solve_pivot u_pivot (
      .clk           (clk),
      .rst_n         (rst_n),
      .check         (pivot_check || root_valid),
      .pivot         (root_valid ? root_value : acc_rd_data.re),
      .floor_absolute(root_valid ? FLOAT_ZERO : floor_absolute),
      .fail          (pivot_fail),
      .out_valid     (pivot_out_valid),
      .inverse       (inverse_next)
  );

  // Operand stages
  logic op_valid_q0;
  op_t op_q0;
  logic op_valid_q1;
  op_t op_q1;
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
  logic mac_out_valid;
  dr_cfloat_t mac_result;
  logic mac_overflow;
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
      mat_wr_addr = mac_out_tag.mat_addr;
      mat_wr_data = mac_result;
      acc_wr_en   = mac_out_valid && (mac_out_tag.dest == DEST_ACC);
      acc_wr_addr = mac_out_tag.acc_addr;
      acc_wr_data = mac_result;
    end

    mat_rd_en   = op_valid_q0;
    mat_rd_addr = op_q0.mat_addr;
    acc_rd_en   = op_valid_q0 || (state == S_PIVOT_READ) || (state == S_OUT_READ);
    if (state == S_PIVOT_READ) begin
      acc_rd_addr = {1'b0, column};
    end else if (state == S_OUT_READ) begin
      acc_rd_addr = vector_address(step);
    end else begin
      acc_rd_addr = op_q0.acc_addr;
    end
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

  dr_cfloat_t output_value;
  logic [1:0] output_saturated;

  always_comb begin
    output_value.re = rescale(acc_rd_data.re, output_shift, output_saturated[0]);
    output_value.im = rescale(acc_rd_data.im, output_shift, output_saturated[1]);
  end

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      after_drain <= S_IDLE;
      size <= '0;
      last_index <= '0;
      column <= '0;
      step <= '0;
      slot <= '0;
      output_shift <= '0;
      rho <= FLOAT_ZERO;
      floor_relative <= FLOAT_ZERO;
      reciprocal <= FLOAT_ONE;
      overflow_seen <= 1'b0;
      pivot_failed <= 1'b0;
      cycle_count <= '0;
      solve_cycles <= '0;
      inflight <= '0;
      rsp_valid <= 1'b0;
      rsp <= '0;
    end else begin
      inflight <= inflight + INFLIGHT_W'(issue_valid) - INFLIGHT_W'(mac_out_valid);
      if (state != S_IDLE) cycle_count <= cycle_count + 32'd1;
      if (mac_out_valid && mac_overflow) overflow_seen <= 1'b1;

      unique case (state)
        S_IDLE: begin
          if (request_fire && req.op == DR_SOLVE_RUN) begin
            size <= req.size;
            last_index <= index_t'(req.size - DR_SIZE_W'(1));
            output_shift <= (DR_BFP_EXP_W + 1)'(req.vector_exp)
                - (DR_BFP_EXP_W + 1)'(req.matrix_exp);
            rho <= req.rho;
            floor_relative <= req.pivot_floor;
            reciprocal <= (req.size <= DR_SIZE_W'(SIZE_MAX)) ? RECIPROCALS[req.size] : FLOAT_ONE;
            overflow_seen <= 1'b0;
            pivot_failed <= 1'b0;
            cycle_count <= 32'd1;
            column <= '0;
            state <= S_START;
          end
        end

        S_START: begin
          if (!load_busy) state <= S_TRACE;
        end

        S_TRACE: begin
          state <= S_DRAIN;
          if (column == last_index) begin
            column <= '0;
            after_drain <= S_MEAN;
          end else begin
            column <= column + index_t'(1);
            after_drain <= S_TRACE;
          end
        end

        S_MEAN: begin
          state <= S_DRAIN;
          after_drain <= S_SCALARS;
          slot <= '0;
        end

        S_SCALARS: begin
          if (slot == '0) begin
            slot <= SLOT_W'(1);
          end else begin
            slot <= '0;
            state <= S_DRAIN;
            after_drain <= S_COL_LOAD;
          end
        end

        S_COL_LOAD: begin
          slot <= slot + SLOT_W'(1);
          if (round_done) begin
            slot <= '0;
            step <= '0;
            if (column == '0) begin
              state <= S_DRAIN;
              after_drain <= S_PIVOT_READ;
            end else begin
              state <= S_COL_ROUND;
            end
          end
        end

        S_COL_ROUND: begin
          slot <= slot + SLOT_W'(1);
          if (round_done) begin
            slot <= '0;
            if (step == column - index_t'(1)) begin
              state <= S_DRAIN;
              after_drain <= S_PIVOT_READ;
            end else begin
              step <= step + index_t'(1);
            end
          end
        end

        S_PIVOT_READ: begin
          state <= S_PIVOT_CHECK;
        end

        S_PIVOT_CHECK: begin
          if (pivot_fail) begin
            pivot_failed <= 1'b1;
            rsp_valid <= 1'b1;
            rsp <= '0;
            rsp.index <= DR_COEFF_W'(column);
            rsp.last <= 1'b1;
            rsp.failed <= 1'b1;
            rsp.overflow <= overflow_seen;
            state <= S_FAIL_HOLD;
          end else begin
            state <= S_RSQRT_WAIT;
          end
        end

        S_RSQRT_WAIT: begin
          if (rsqrt_out_valid) begin
            slot  <= '0;
            state <= S_COL_SCALE;
          end
        end

        S_COL_SCALE: begin
          slot <= slot + SLOT_W'(1);
          if (round_done) begin
            slot <= '0;
            if (column == last_index) begin
              step <= '0;
              state <= S_DRAIN;
              after_drain <= S_FWD_SCALE;
            end else begin
              column <= column + index_t'(1);
              state  <= S_COL_LOAD;
            end
          end
        end

        S_FWD_SCALE: begin
          state <= S_DRAIN;
          slot <= '0;
          after_drain <= (step == last_index) ? S_BACK_SCALE : S_FWD_ROUND;
        end

        S_FWD_ROUND: begin
          slot <= slot + SLOT_W'(1);
          if (round_done) begin
            slot  <= '0;
            step  <= step + index_t'(1);
            state <= S_FWD_SCALE;
          end
        end

        S_BACK_SCALE: begin
          state <= S_DRAIN;
          slot <= '0;
          after_drain <= (step == '0) ? S_OUT_READ : S_BACK_ROUND;
        end

        S_BACK_ROUND: begin
          slot <= slot + SLOT_W'(1);
          if (round_done) begin
            slot  <= '0;
            step  <= step - index_t'(1);
            state <= S_BACK_SCALE;
          end
        end

        S_OUT_READ: begin
          state <= S_OUT_LOAD;
        end

        S_OUT_LOAD: begin
          rsp_valid <= 1'b1;
          rsp <= '0;
          rsp.index <= DR_COEFF_W'(step);
          rsp.last <= (step == last_index);
          rsp.overflow <= overflow_seen || (|output_saturated);
          rsp.value <= output_value;
          if (|output_saturated) overflow_seen <= 1'b1;
          state <= S_OUT_HOLD;
        end

        S_OUT_HOLD: begin
          if (rsp_ready) begin
            rsp_valid <= 1'b0;
            if (rsp.last) begin
              solve_cycles <= cycle_count;
              state <= S_IDLE;
            end else begin
              step  <= step + index_t'(1);
              state <= S_OUT_READ;
            end
          end
        end

        S_FAIL_HOLD: begin
          if (rsp_ready) begin
            rsp_valid <= 1'b0;
            solve_cycles <= cycle_count;
            state <= S_IDLE;
          end
        end

        S_DRAIN: begin
          if (inflight == '0) state <= after_drain;
        end

        default: state <= S_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Response handshake
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));

  // Requests are taken only when idle
  assert property (@(posedge clk) disable iff (!rst_n) req_ready |-> state == S_IDLE);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !req_ready);

  // A failed solve gives one beat and no solution
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp.failed |-> rsp.last);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp.failed |-> !pivot_failed);

  // Solution beats come in index order and end at K - 1
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && rsp_ready && !rsp.last |=> !rsp_valid ##1 !rsp_valid ##1
                   rsp_valid && rsp.index == $past(
      rsp.index, 3
  ) + DR_COEFF_W'(1));
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid && !rsp.failed |-> rsp.last == (rsp.index == DR_COEFF_W'(size - 1)));

  // Every issued operation comes back exactly once
  assert property (@(posedge clk) disable iff (!rst_n) mac_out_valid |-> inflight != '0);
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= INFLIGHT_W'(ROUND_MIN));

  // Loads never meet MAC write-back, and pivots go to dr_rsqrt one at a time
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> !mac_out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) rsqrt_out_valid |-> state == S_RSQRT_WAIT);

  // The loop borrows the root only while idle, with a positive value
  assert property (@(posedge clk) disable iff (!rst_n)
                   root_valid |-> state == S_IDLE && !root_pending && !pivot_fail);
  assert property (@(posedge clk) disable iff (!rst_n) request_fire |-> !root_pending);


  // Sizes outside 1 to K are not accepted
  assert property (@(posedge clk) disable iff (!rst_n)
                   request_fire && req.op == DR_SOLVE_RUN |->
                   req.size != '0 && req.size <= DR_SIZE_W'(SIZE_MAX));
`endif

endmodule
