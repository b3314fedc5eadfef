// dr_corr feeding dr_solve, with the testbench playing dr_align and the
// run command of dr_loop. The solution is checked against lstsq.
module tb_chain;
  import dr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  `include "case_files.svh"

  `include "tb_corr_core.svh"

  logic run_valid;
  dr_solve_req_t run;
  logic solver_req_valid;
  logic solver_req_ready;
  dr_solve_req_t solver_req;
  logic solution_valid;
  logic solution_ready;
  dr_solve_rsp_t solution;
  logic [31:0] solve_cycles;

  // The run beat is offered only after dr_corr has answered
  assign solver_req_valid = run_valid || solve_valid;
  assign solver_req = run_valid ? run : solve_req;
  assign solve_ready = solver_req_ready && !run_valid;

  dr_solve #(
      .CFG  (DR_CFG_DEFAULT),
      .req_t(dr_solve_req_t),
      .rsp_t(dr_solve_rsp_t)
  ) solver (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (solver_req_valid),
      .req_ready   (solver_req_ready),
      .req         (solver_req),
      .rsp_valid   (solution_valid),
      .rsp_ready   (solution_ready),
      .rsp         (solution),
      .solve_cycles(solve_cycles),
      .root_valid  (1'b0),
      .root_value  ('0),
      .root_done   (),
      .root_inverse()
  );

  logic solution_done;
  logic [31:0] rho_bits;
  logic [31:0] floor_bits;

  // Solution beats
  initial begin
    solution_ready = 1'b1;
    forever begin
      @(negedge clk);
      if (rst_n && solution_valid && solution_ready) begin
        $fdisplay(result_file, "x %0d %0d %0d %08x %08x", solution.index, solution.failed,
                  solution.overflow, solution.value.re, solution.value.im);
        if (solution.last) solution_done = 1'b1;
      end
    end
  end

  initial begin
    int case_file;
    corr_case_t info;
    longint unsigned start_cycle;
    longint unsigned run_cycle;
    longint unsigned corr_cycles;

    run_valid = 1'b0;
    run = '0;
    rho_bits = 32'h358637bd;
    floor_bits = 32'h2edbe6ff;
    start_cases(case_file);

    while (next_case(
        case_file, info
    )) begin
      passes = 0;
      solution_done = 1'b0;
      req_valid = 1'b1;
      while (!req_ready) @(negedge clk);
      start_cycle = cycle + 1;
      @(negedge clk);
      req_valid = 1'b0;

      rsp_ready = 1'b1;
      while (!rsp_valid) @(negedge clk);
      corr_cycles = cycle + 1 - start_cycle;
      run = '0;
      run.op = DR_SOLVE_RUN;
      run.size = rsp.size;
      run.matrix_exp = rsp.matrix_exp;
      run.vector_exp = rsp.vector_exp;
      run.rho = rho_bits;
      run.pivot_floor = floor_bits;
      @(negedge clk);
      rsp_ready = 1'b0;

      run_valid = 1'b1;
      while (!solver_req_ready) @(negedge clk);
      run_cycle = cycle + 1;
      @(negedge clk);
      run_valid = 1'b0;
      while (!solution_done) @(negedge clk);
      $fdisplay(result_file, "result %0d %0d %0d %0d", info.id, run.size, corr_cycles,
                cycle - run_cycle);
      $display("case %0d: K = %0d, correlation %0d cycles, solve %0d cycles", info.id, run.size,
               corr_cycles, cycle - run_cycle);
    end

    close_case_files(case_file, result_file);
  end

endmodule
