// Regularized complex least-squares solver for the adaptation engine.
// Entries arrive in block floating point and are stored as floats, then a run
// adds rho * trace / K to the diagonal, factors in place by Cholesky and does
// forward and back substitution. Every step is c +/- a * b on one pipelined
// complex MAC, with independent dot products interleaved to hide its latency.
// The diagonal keeps 1 / L_jj from dr_rsqrt, so nothing divides.
module dr_solve
  import dr_pkg::*;
  import dr_solve_pkg::*;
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
  localparam dr_float_t FLOAT_ZERO = '0;

  if (SIZE_MAX > DR_COEFF_MAX || (1 << INDEX_W) != SIZE_MAX) begin : g_size_check
    $error("dr_solve needs a power-of-two coefficient count up to DR_COEFF_MAX");
  end

  // Request intake
  logic idle;
  logic request_fire;
  logic load_fire;
  logic run_start;

  // Requests wait one cycle after reset so none is taken in the release cycle
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  assign req_ready = out_of_reset && idle;
  assign request_fire = req_valid && req_ready;
  assign load_fire = request_fire && (req.op != DR_SOLVE_RUN);
  assign run_start = request_fire && (req.op == DR_SOLVE_RUN);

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

  // Pivot test and reciprocal square root. While the solver is idle the
  // loop borrows the root for its NMSE and gain ratios, one at a time.
  logic pivot_check;
  logic pivot_fail;
  logic pivot_out_valid;
  logic rsqrt_out_valid;
  logic root_pending;
  dr_float_t inverse_next;
  dr_float_t pivot_value;
  dr_float_t floor_absolute;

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
      .pivot         (root_valid ? root_value : pivot_value),
      .floor_absolute(root_valid ? FLOAT_ZERO : floor_absolute),
      .fail          (pivot_fail),
      .out_valid     (pivot_out_valid),
      .inverse       (inverse_next)
  );

  // Sequencer and datapath
  logic issue_valid;
  dr_solve_op_t issue_op;
  logic mac_out_valid;
  logic mac_overflow;
  logic direct_read;
  dr_solve_acc_addr_t direct_read_addr;
  dr_cfloat_t output_value;
  logic [1:0] output_saturated;

  dr_solve_seq #(
      .CFG  (CFG),
      .rsp_t(rsp_t)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_start       (run_start),
      .run_size        (req.size),
      .load_busy       (load_busy),
      .idle            (idle),
      .issue_valid     (issue_valid),
      .issue_op        (issue_op),
      .mac_out_valid   (mac_out_valid),
      .mac_overflow    (mac_overflow),
      .pivot_check     (pivot_check),
      .pivot_fail      (pivot_fail),
      .rsqrt_out_valid (rsqrt_out_valid),
      .direct_read     (direct_read),
      .direct_read_addr(direct_read_addr),
      .output_value    (output_value),
      .output_saturated(output_saturated),
      .rsp_valid       (rsp_valid),
      .rsp_ready       (rsp_ready),
      .rsp             (rsp),
      .solve_cycles    (solve_cycles)
  );

  dr_solve_datapath #(
      .CFG(CFG)
  ) u_datapath (
      .clk             (clk),
      .rst_n           (rst_n),
      .run_start       (run_start),
      .run_size        (req.size),
      .run_matrix_exp  (req.matrix_exp),
      .run_vector_exp  (req.vector_exp),
      .run_rho         (req.rho),
      .run_pivot_floor (req.pivot_floor),
      .load_valid      (load_valid),
      .load_vector     (load_vector),
      .load_row        (load_row),
      .load_col        (load_col),
      .load_value      (load_value),
      .issue_valid     (issue_valid),
      .issue_op        (issue_op),
      .mac_out_valid   (mac_out_valid),
      .mac_overflow    (mac_overflow),
      .direct_read     (direct_read),
      .direct_read_addr(direct_read_addr),
      .pivot_value     (pivot_value),
      .floor_absolute  (floor_absolute),
      .rsqrt_out_valid (rsqrt_out_valid),
      .inverse_next    (inverse_next),
      .output_value    (output_value),
      .output_saturated(output_saturated)
  );

`ifndef SYNTHESIS
  // Requests are taken only when idle
  assert property (@(posedge clk) disable iff (!rst_n) req_ready |-> idle);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> !req_ready);

  // The loop borrows the root only while idle, with a positive value
  assert property (@(posedge clk) disable iff (!rst_n)
                   root_valid |-> idle && !root_pending && !pivot_fail);
  assert property (@(posedge clk) disable iff (!rst_n) request_fire |-> !root_pending);

  // Sizes outside 1 to K are not accepted
  assert property (@(posedge clk) disable iff (!rst_n)
                   request_fire && req.op == DR_SOLVE_RUN |->
                   req.size != '0 && req.size <= DR_SIZE_W'(SIZE_MAX));
`endif

endmodule
