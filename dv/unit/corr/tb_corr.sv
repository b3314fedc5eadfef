// dr_corr unit testbench. It plays dr_align, replaying the pairs of a case
// for every pass request, and logs what dr_corr sends towards dr_solve.
module tb_corr;
  import dr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  `include "case_files.svh"

  `include "tb_corr_core.svh"

  // Beats towards dr_solve, with backpressure in the gap cases
  initial begin
    solve_ready = 1'b0;
    forever begin
      @(negedge clk);
      solve_ready = gaps ? ($urandom_range(0, 2) != 0) : 1'b1;
      if (rst_n && solve_valid && solve_ready) begin
        $fdisplay(result_file, "%s %0d %0d %0d %0d", (solve_req.op == DR_SOLVE_VECTOR) ? "v" : "m",
                  solve_req.row, solve_req.col, solve_req.value.re, solve_req.value.im);
      end
    end
  end

  initial begin
    int case_file;
    corr_case_t info;
    longint unsigned start_cycle;

    start_cases(case_file);
    while (next_case(
        case_file, info
    )) begin
      // A reset case runs into a reset first, then again in full
      for (int attempt = (info.reset_after != 0) ? 0 : 1; attempt < 2; attempt++) begin
        passes = 0;
        req_valid = 1'b1;
        while (!req_ready) @(negedge clk);
        start_cycle = cycle + 1;
        @(negedge clk);
        req_valid = 1'b0;

        if (attempt == 0) begin
          repeat (info.reset_after) @(negedge clk);
          rst_n = 1'b0;
          repeat (2) begin
            @(negedge clk);
            if (req_ready || pass_valid || pair_ready || solve_valid || rsp_valid)
              fail_now($sformatf("case %0d: a port is active during reset", info.id));
          end
          $fdisplay(result_file, "abort");
          rst_n = 1'b1;
          continue;
        end

        rsp_ready = 1'b1;
        while (!rsp_valid) @(negedge clk);
        $fdisplay(result_file, "result %0d %0d %0d %0d %0d %0d %0d %0d", info.id, rsp.size,
                  rsp.matrix_exp, rsp.vector_exp, rsp.error_energy, rsp.reference_energy,
                  cycle + 1 - start_cycle, gaps);
        $display("case %0d: K = %0d, N = %0d, %0d passes, %0d cycles", info.id, rsp.size,
                 sample_count, passes, cycle + 1 - start_cycle);
        @(negedge clk);
        rsp_ready = 1'b0;
      end
    end

    close_case_files(case_file, result_file);
  end

endmodule
